// Stream table

module ets_stream_table
  import ets_pkg::*;
  import ets_stream_pkg::*;
#(
    parameter int unsigned STREAMS = NUM_STREAMS
) (
    input logic                    clk,
    input logic                    rst_n,
          ets_stream_if.table_side lookup,
          ets_regwin_if.unit       win
);

  localparam int unsigned BUCKETS = STREAMS / BUCKET_ENTRIES;
  localparam int unsigned INDEX_W = $clog2(BUCKETS);
  localparam int unsigned TAG_W = 8;
  localparam int unsigned ENTRY_BITS = $bits(ets_stream_entry_t);

  // Register window
  logic                            cmd_valid;
  ets_stream_op_e                  cmd_op;
  ets_stream_entry_t               cmd_entry;
  logic                            busy;
  logic                            done;
  ets_status_e                     done_status;
  ets_stream_entry_t               read_back;
  logic              [COUNT_W-1:0] count;

  ets_stream_regwin u_regwin (
      .clk        (clk),
      .rst_n      (rst_n),
      .win        (win),
      .cmd_valid  (cmd_valid),
      .cmd_op     (cmd_op),
      .cmd_entry  (cmd_entry),
      .busy       (busy),
      .done       (done),
      .done_status(done_status),
      .read_back  (read_back),
      .count      (count)
  );

  // Command engine
  logic                             read_request;
  logic               [INDEX_W-1:0] read_index    [WAYS];
  ets_stream_key_t                  read_key;
  logic               [ SLOT_W-1:0] read_select;
  logic                             read_accept;
  logic                             read_done;
  logic                             read_hit;
  logic               [ SLOT_W-1:0] read_slot;
  logic               [  SLOTS-1:0] read_valids;
  ets_stream_entry_t                read_entry;
  ets_stream_window_t               read_window;
  logic                             write_request;
  logic               [ SLOT_W-1:0] write_slot;
  logic               [INDEX_W-1:0] write_index;
  ets_stream_entry_t                write_entry;
  logic                             write_grant;
  logic                             sweep_active;
  logic               [INDEX_W-1:0] sweep_index;

  ets_stream_command #(
      .STREAMS(STREAMS)
  ) u_command (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_op       (cmd_op),
      .cmd_entry    (cmd_entry),
      .busy         (busy),
      .done         (done),
      .done_status  (done_status),
      .read_back    (read_back),
      .count        (count),
      .read_request (read_request),
      .read_index   (read_index),
      .read_key     (read_key),
      .read_select  (read_select),
      .read_accept  (read_accept),
      .read_done    (read_done),
      .read_hit     (read_hit),
      .read_slot    (read_slot),
      .read_valids  (read_valids),
      .read_entry   (read_entry),
      .read_window  (read_window),
      .write_request(write_request),
      .write_slot   (write_slot),
      .write_index  (write_index),
      .write_entry  (write_entry),
      .write_grant  (write_grant),
      .sweep_active (sweep_active),
      .sweep_index  (sweep_index)
  );

  // Stage 1: take a lookup, or a command read in a cycle without one
  logic                          s1_valid;
  logic                          s1_command;
  ets_stream_key_t               s1_key;
  logic            [  TAG_W-1:0] s1_tag;
  logic            [INDEX_W-1:0] s1_index   [WAYS];
  logic            [ SLOT_W-1:0] s1_select;

  assign read_accept = read_request && !lookup.lookup_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s1_command <= 1'b0;
    end else begin
      s1_valid   <= lookup.lookup_valid || read_request;
      s1_command <= read_accept;
    end
  end

  always_ff @(posedge clk) begin
    s1_key    <= lookup.lookup_valid ? lookup.lookup_key : read_key;
    s1_tag    <= lookup.lookup_tag;
    s1_index  <= read_index;
    s1_select <= read_select;
  end

  // Stage 2: hash a lookup's key; a command brings its own buckets. The
  // RAM inputs are decided here and come from flops.
  logic                          s2_valid;
  logic                          s2_command;
  ets_stream_key_t               s2_key;
  logic            [  TAG_W-1:0] s2_tag;
  logic            [ SLOT_W-1:0] s2_select;
  logic            [INDEX_W-1:0] s1_hash     [WAYS];
  logic                          sweep_write;

  ets_stream_hash #(
      .INDEX_W(INDEX_W)
  ) u_hash (
      .key  (s1_key),
      .index(s1_hash)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid    <= 1'b0;
      s2_command  <= 1'b0;
      sweep_write <= 1'b0;
    end else begin
      s2_valid    <= s1_valid;
      s2_command  <= s1_command;
      sweep_write <= sweep_active;
    end
  end

  always_ff @(posedge clk) begin
    s2_key    <= s1_key;
    s2_tag    <= s1_tag;
    s2_select <= s1_select;
  end

  // Read both buckets. A command write takes a cycle with no read, and the
  // clearing after reset takes every cycle, so its lookups miss. The write
  // data comes straight from the command engine, which holds it for the
  // cycle after the grant and keeps it zero while it clears.
  logic              [ENTRY_BITS-1:0] ram_rdata   [SLOTS];
  ets_stream_entry_t                  slot_entry  [SLOTS];

  // Read only by the bound assertions
  // verilator lint_off UNUSEDSIGNAL
  logic              [     SLOTS-1:0] slot_writes;
  // verilator lint_on UNUSEDSIGNAL

  assign write_grant = write_request && !s1_valid && !sweep_active;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    localparam int unsigned WAY = s / BUCKET_ENTRIES;
    logic               slot_write;
    logic               ram_en;
    logic               ram_we;
    logic [INDEX_W-1:0] ram_addr;

    assign slot_write = write_grant && (write_slot == SLOT_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_en <= 1'b0;
        ram_we <= 1'b0;
      end else begin
        ram_en <= s1_valid || sweep_active || slot_write;
        ram_we <= sweep_active || slot_write;
      end
    end

    always_ff @(posedge clk) begin
      if (sweep_active) ram_addr <= sweep_index;
      else if (s1_valid) ram_addr <= s1_command ? s1_index[WAY] : s1_hash[WAY];
      else ram_addr <= write_index;
    end

    assign slot_writes[s] = ram_we;

    ets_ram_sp #(
        .WIDTH(ENTRY_BITS),
        .DEPTH(BUCKETS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(write_entry),
        .rdata(ram_rdata[s])
    );

    assign slot_entry[s] = ram_rdata[s];
  end

  // Stage 3: compare the eight entries with the key
  logic                         s3_valid;
  logic                         s3_command;
  logic                         s3_blank;
  ets_stream_key_t              s3_key;
  logic            [ TAG_W-1:0] s3_tag;
  logic            [SLOT_W-1:0] s3_select;
  logic            [ SLOTS-1:0] s3_match;
  logic            [ SLOTS-1:0] s3_valids;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid   <= 1'b0;
      s3_command <= 1'b0;
      s3_blank   <= 1'b0;
    end else begin
      s3_valid   <= s2_valid;
      s3_command <= s2_command;
      s3_blank   <= sweep_write;
    end
  end

  always_ff @(posedge clk) begin
    s3_key    <= s2_key;
    s3_tag    <= s2_tag;
    s3_select <= s2_select;
  end

  // A frame of key kind none never hits, but commands treat it as a key
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      s3_valids[s] = slot_entry[s].valid && !s3_blank;
      s3_match[s] = s3_valids[s] && (slot_entry[s].key == s3_key)
          && (s3_command || (s3_key.kind != KEY_NONE));
    end
  end

  // Stage 4: keep the windows, the hits and the entry a command selected
  logic                           s4_valid;
  logic                           s4_command;
  logic               [TAG_W-1:0] s4_tag;
  logic               [SLOTS-1:0] s4_match;
  logic               [SLOTS-1:0] s4_valids;
  ets_stream_window_t             s4_window  [SLOTS];
  ets_stream_entry_t              s4_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid   <= 1'b0;
      s4_command <= 1'b0;
    end else begin
      s4_valid   <= s3_valid;
      s4_command <= s3_command;
    end
  end

  always_ff @(posedge clk) begin
    s4_tag    <= s3_tag;
    s4_match  <= s3_match;
    s4_valids <= s3_valids;
    s4_entry  <= slot_entry[s3_select];
    for (int s = 0; s < SLOTS; s++) begin
      s4_window[s] <= slot_entry[s].window;
    end
  end

  // Stage 5: the first hit's window
  logic                            hit_any;
  logic               [SLOT_W-1:0] hit_slot;
  ets_stream_window_t              hit_window;

  always_comb begin
    hit_any    = 1'b0;
    hit_slot   = '0;
    hit_window = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (s4_match[s]) begin
        hit_any    = 1'b1;
        hit_slot   = SLOT_W'(s);
        hit_window = s4_window[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup.result_valid <= 1'b0;
      read_done           <= 1'b0;
    end else begin
      lookup.result_valid <= s4_valid && !s4_command;
      read_done           <= s4_valid && s4_command;
    end
  end

  always_ff @(posedge clk) begin
    lookup.result_tag       <= s4_tag;
    lookup.result_hit       <= hit_any;
    lookup.result_id        <= hit_window.id;
    lookup.result_offset    <= hit_window.offset;
    lookup.result_length    <= hit_window.length;
    lookup.result_bin_shift <= hit_window.bin_shift;
    read_hit                <= hit_any;
    read_slot               <= hit_slot;
    read_valids             <= s4_valids;
    read_entry              <= s4_entry;
    read_window             <= hit_window;
  end

endmodule
