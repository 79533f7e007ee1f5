// Cross-tap kept sink frames

module ets_xtap_kept
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup by a source frame, two cycles to the result
    input  logic                       lookup_valid,
    input  ets_xkey_t                  lookup_key,
    input  ets_time_t                  lookup_ts,
    output logic                       match_found,
    output logic      [KEPT_IDX_W-1:0] match_index,
    output ets_time_t                  match_ts,

    // Changes, at most one a cycle
    input  logic                        push,
    input  ets_xkept_t                  push_entry,
    input  logic                        remove,
    input  logic       [KEPT_IDX_W-1:0] remove_index,
    input  logic                        flush,
    output logic                        full,

    // Release of the oldest frame once the source has passed it
    input  logic                         release_allow,
    input  ets_time_t                    source_time,
    output logic                         released,
    output logic      [KEPT_COUNT_W-1:0] count
);

  ets_xkept_t                  entries     [KEPT_DEPTH];
  logic       [KEPT_DEPTH-1:0] used;
  logic                        take_oldest;
  logic                        shift;
  logic       [KEPT_IDX_W-1:0] shift_from;

  assign full = used[KEPT_DEPTH-1];

  // Stage 1: compare every kept frame with the source frame, key and time
  // apart
  logic [KEPT_DEPTH-1:0] key_1;
  logic [KEPT_DEPTH-1:0] later_1;
  logic [KEPT_DEPTH-1:0] hit_1;
  logic                  valid_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < KEPT_DEPTH; i++) begin
      key_1[i]   <= used[i] && (entries[i].key == lookup_key);
      later_1[i] <= !(entries[i].ts < lookup_ts);
    end
  end

  // Stage 2: the oldest hit
  assign hit_1 = key_1 & later_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_found <= 1'b0;
    end else begin
      match_found <= valid_1 && (|hit_1);
    end
  end

  always_ff @(posedge clk) begin
    match_index <= '0;
    match_ts    <= entries[0].ts;
    for (int i = KEPT_DEPTH - 1; i >= 0; i--) begin
      if (hit_1[i]) begin
        match_index <= KEPT_IDX_W'(i);
        match_ts    <= entries[i].ts;
      end
    end
  end

  // Check the oldest frame against the source time. A result counts only
  // if the oldest frame has not changed since it was started.
  logic                       check_valid;
  logic                       passed;
  logic                 [1:0] check_age;
  logic                       check_live;

  // The release needs only the compare with a zero limit
  // verilator lint_off UNUSEDSIGNAL
  ets_xlatency_unused_t       release_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign check_valid = used[0] && release_allow && !check_live;

  ets_xtap_latency u_release (
      .clk         (clk),
      .later       (source_time),
      .earlier     (entries[0].ts),
      .min_ns      ('0),
      .max_ns      ('0),
      .timeout_ns  ('0),
      .negative    (release_unused.negative),
      .below_min   (release_unused.below_min),
      .above_max   (release_unused.above_max),
      .past_timeout(passed),
      .latency_ns  (release_unused.latency_ns)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush || shift || push) begin
      check_live <= 1'b0;
      check_age  <= '0;
    end else if (check_valid) begin
      check_live <= 1'b1;
      check_age  <= 2'd1;
    end else if (check_live && check_age != 2'd2) begin
      check_age <= check_age + 1'b1;
    end else begin
      check_live <= 1'b0;
    end
  end

  assign take_oldest = check_live && (check_age == 2'd2) && passed && release_allow;
  assign released    = take_oldest && !remove && !push;

  // Remove by shifting the younger frames down
  assign shift       = remove || released;
  assign shift_from  = remove ? remove_index : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      used <= '0;
    end else if (shift) begin
      for (int i = 0; i < KEPT_DEPTH; i++) begin
        if (KEPT_IDX_W'(i) >= shift_from) begin
          used[i] <= (i + 1 < KEPT_DEPTH) ? used[i+1] : 1'b0;
        end
      end
    end else if (push && !full) begin
      used[count[KEPT_IDX_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      for (int i = 0; i < KEPT_DEPTH - 1; i++) begin
        if (KEPT_IDX_W'(i) >= shift_from) entries[i] <= entries[i+1];
      end
    end else if (push && !full) begin
      entries[count[KEPT_IDX_W-1:0]] <= push_entry;
    end
  end

  // Count the kept frames
  always_comb begin
    count = '0;
    for (int i = 0; i < KEPT_DEPTH; i++) begin
      count = count + KEPT_COUNT_W'(used[i]);
    end
  end

endmodule
