// Cross-tap hashed index

module ets_xtap_index
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup, two cycles to the result
    input  logic                       lookup_valid,
    input  ets_xkey_t                  lookup_key,
    input  logic      [RING_IDX_W-1:0] head_index,
    output logic                       match_found,
    output logic      [RING_IDX_W-1:0] match_index,
    output ets_xloc_t                  match_loc,
    output logic                       free_found,
    output ets_xloc_t                  free_loc,

    // Insert and clear, at most one of each a cycle, each slot also given
    // one-hot for the occupancy flops
    input logic                           insert,
    input ets_xloc_t                      insert_loc,
    input ets_xloc_hot_t                  insert_hot,
    input ets_xkey_t                      insert_key,
    input logic          [RING_IDX_W-1:0] insert_index,
    input logic                           clear_match,
    input ets_xloc_hot_t                  match_hot,
    input logic                           clear_head,
    input ets_xloc_hot_t                  head_hot,
    input logic                           flush,

    // Occupied slots, for the bound assertions
    output logic [BUCKET_SLOTS-1:0] occupied[NUM_WAYS][NUM_BUCKETS]
);

  // Slot contents, one RAM per way and slot
  logic       [      BUCKET_W-1:0] read_bucket  [      NUM_WAYS];
  ets_xslot_t                      slot_data    [NUM_CANDIDATES];
  logic       [NUM_CANDIDATES-1:0] write_enable;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    assign read_bucket[w] = bucket_of(lookup_key, w[0]);

    for (genvar s = 0; s < BUCKET_SLOTS; s++) begin : g_slot
      localparam int unsigned C = w * BUCKET_SLOTS + s;

      assign write_enable[C] = insert && (insert_loc.way == w[0]) && (insert_loc.slot == SLOT_W'(s));

      ets_ram_1r1w #(
          .WIDTH($bits(ets_xslot_t)),
          .DEPTH(NUM_BUCKETS)
      ) u_slots (
          .clk    (clk),
          .wr_en  (write_enable[C]),
          .wr_addr(insert_loc.bucket),
          .wr_data({insert_key, insert_index}),
          .rd_en  (lookup_valid),
          .rd_addr(read_bucket[w]),
          .rd_data(slot_data[C])
      );
    end
  end

  // Slot occupancy in flops, so a clear or flush takes one cycle. Each
  // change selects its slot by one-hot bucket and candidate, with the enable
  // taken into the candidates first, so no enable or encoded slot fans out to
  // every flop.
  logic [NUM_CANDIDATES-1:0] insert_candidates;
  logic [NUM_CANDIDATES-1:0] match_candidates;
  logic [NUM_CANDIDATES-1:0] head_candidates;

  assign insert_candidates = insert ? insert_hot.candidate : '0;
  assign match_candidates  = clear_match ? match_hot.candidate : '0;
  assign head_candidates   = clear_head ? head_hot.candidate : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        for (int b = 0; b < NUM_BUCKETS; b++) begin
          occupied[w][b] <= '0;
        end
      end
    end else begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        for (int b = 0; b < NUM_BUCKETS; b++) begin
          for (int s = 0; s < BUCKET_SLOTS; s++) begin
            if ((match_hot.bucket[b] && match_candidates[w*BUCKET_SLOTS+s])
                || (head_hot.bucket[b] && head_candidates[w*BUCKET_SLOTS+s])) begin
              occupied[w][b][s] <= 1'b0;
            end
            if (insert_hot.bucket[b] && insert_candidates[w*BUCKET_SLOTS+s]) begin
              occupied[w][b][s] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Stage 2: compare the eight slots of both buckets
  logic                           valid_2;
  ets_xkey_t                      key_2;
  logic      [      BUCKET_W-1:0] bucket_2[      NUM_WAYS];
  logic      [NUM_CANDIDATES-1:0] hit;
  logic      [NUM_CANDIDATES-1:0] empty;
  logic      [    RING_IDX_W-1:0] age     [NUM_CANDIDATES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    key_2 <= lookup_key;
    for (int w = 0; w < NUM_WAYS; w++) begin
      bucket_2[w] <= read_bucket[w];
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int s = 0; s < BUCKET_SLOTS; s++) begin
        hit[w*BUCKET_SLOTS+s] = occupied[w][bucket_2[w]][s]
                              && (slot_data[w*BUCKET_SLOTS+s].key == key_2);
        empty[w*BUCKET_SLOTS+s] = !occupied[w][bucket_2[w]][s];
        age[w*BUCKET_SLOTS+s] = slot_data[w*BUCKET_SLOTS+s].index - head_index;
      end
    end
  end

  // Stage 3: the oldest hit and the first free slot
  logic [NUM_CANDIDATES-1:0] hit_3;
  logic [NUM_CANDIDATES-1:0] empty_3;
  logic [    RING_IDX_W-1:0] age_3   [NUM_CANDIDATES];
  logic [    RING_IDX_W-1:0] index_3 [NUM_CANDIDATES];
  logic [      BUCKET_W-1:0] bucket_3[      NUM_WAYS];

  always_ff @(posedge clk) begin
    hit_3   <= valid_2 ? hit : '0;
    empty_3 <= empty;
    for (int c = 0; c < NUM_CANDIDATES; c++) begin
      age_3[c]   <= age[c];
      index_3[c] <= slot_data[c].index;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      bucket_3[w] <= bucket_2[w];
    end
  end

  // Pick by a tree of pairwise compares, a hit beating a miss
  localparam int unsigned LEVELS = $clog2(NUM_CANDIDATES);

  logic [LEVELS-1:0] best;

  always_comb begin
    logic [LEVELS-1:0] winner[NUM_CANDIDATES];
    for (int c = 0; c < NUM_CANDIDATES; c++) begin
      winner[c] = LEVELS'(c);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int c = 0; c < (NUM_CANDIDATES >> (level + 1)); c++) begin
        logic [LEVELS-1:0] left;
        logic [LEVELS-1:0] right;
        left  = winner[2*c];
        right = winner[2*c+1];
        if (!hit_3[left] || (hit_3[right] && (age_3[right] < age_3[left]))) begin
          winner[c] = right;
        end else begin
          winner[c] = left;
        end
      end
    end
    best = winner[0];
  end

  assign match_found      = |hit_3;
  assign match_index      = index_3[best];
  assign match_loc.way    = best[LEVELS-1];
  assign match_loc.slot   = SLOT_W'(best);
  assign match_loc.bucket = bucket_3[best[LEVELS-1]];

  // Free slot in the less loaded bucket, way 0 on a tie
  localparam int unsigned COUNT_W = $clog2(BUCKET_SLOTS + 1);

  logic [COUNT_W-1:0] used_count[NUM_WAYS];
  logic               free_way;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      used_count[w] = '0;
      for (int s = 0; s < BUCKET_SLOTS; s++) begin
        used_count[w] = used_count[w] + COUNT_W'(!empty_3[w*BUCKET_SLOTS+s]);
      end
    end
    free_way   = used_count[1] < used_count[0];
    free_found = used_count[free_way] != COUNT_W'(BUCKET_SLOTS);
    free_loc   = '0;
    for (int s = BUCKET_SLOTS - 1; s >= 0; s--) begin
      if (empty_3[int'(free_way)*BUCKET_SLOTS+s]) free_loc.slot = SLOT_W'(s);
    end
    free_loc.way    = free_way;
    free_loc.bucket = bucket_3[free_way];
  end

endmodule
