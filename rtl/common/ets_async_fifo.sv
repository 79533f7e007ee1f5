// Asynchronous FIFO with two-sided reset flush

module ets_async_fifo #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned STAGES = 2,
    // Drain the words of a write side reset alone instead of clearing them
    parameter  bit          DRAIN  = 1'b0,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    // Write side
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_push,
    input  logic [WIDTH-1:0] wr_data,
    output logic [PTR_W-1:0] wr_free,
    output logic             wr_ready,
    output logic             wr_peer_reset,

    // Read side
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    output logic [WIDTH-1:0] rd_data,
    input  logic             rd_pop,
    output logic             rd_ready,
    output logic             rd_peer_reset,

    // Drain after a write side reset
    input  logic rd_drain_release,
    output logic rd_draining,
    output logic rd_drain_final
);

  localparam int unsigned MAX_BITS = 4096;
  localparam logic [PTR_W-1:0] DEPTH_COUNT = PTR_W'(DEPTH);

  // Check parameters
  if (WIDTH * DEPTH > MAX_BITS) begin : g_size_check
    $error("ets_async_fifo storage exceeds 4096 bits");
  end
  if ((DEPTH < 2) || ((1 << ADDR_W) != DEPTH)) begin : g_depth_check
    $error("ets_async_fifo depth must be a power of two");
  end

  logic [WIDTH-1:0] storage        [DEPTH];

  logic             wr_req;
  logic             wr_ack;
  logic             wr_alive;
  logic             wr_clear;
  logic [PTR_W-1:0] wr_bin;
  logic [PTR_W-1:0] wr_gray;
  logic [PTR_W-1:0] wr_bin_next;
  logic [PTR_W-1:0] wr_free_q;
  logic [PTR_W-1:0] wr_peer_gray;
  logic [PTR_W-1:0] wr_peer_bin;
  logic             wr_accept;

  logic             rd_req;
  logic             rd_ack;
  logic             rd_alive;
  logic             rd_clear;
  logic [PTR_W-1:0] rd_bin;
  logic [PTR_W-1:0] rd_gray;
  logic [PTR_W-1:0] rd_bin_next;
  logic [PTR_W-1:0] rd_peer_gray;
  logic             rd_accept;
  logic             rd_open;

  // The write side's flush neither drains nor needs a release
  /* verilator lint_off UNUSEDSIGNAL */
  logic             wr_draining;
  logic             wr_drain_final;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] from_gray(input logic [PTR_W-1:0] value);
    logic [PTR_W-1:0] result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // Write side flush
  ets_cdc_flush #(
      .PTR_W (PTR_W),
      .STAGES(STAGES),
      .DRAIN (1'b0),
      .KEEP  (DRAIN)
  ) u_wr_flush (
      .clk          (wr_clk),
      .rst_n        (wr_rst_n),
      .req          (wr_req),
      .ack          (wr_ack),
      .alive        (wr_alive),
      .peer_req     (rd_req),
      .peer_ack     (rd_ack),
      .peer_alive   (rd_alive),
      .peer_ptr     (rd_gray),
      .peer_ptr_sync(wr_peer_gray),
      .ready        (wr_ready),
      .clear        (wr_clear),
      .peer_reset   (wr_peer_reset),
      .drain_release(1'b0),
      .draining     (wr_draining),
      .drain_final  (wr_drain_final)
  );

  // Read side flush
  ets_cdc_flush #(
      .PTR_W (PTR_W),
      .STAGES(STAGES),
      .DRAIN (DRAIN),
      .KEEP  (1'b0)
  ) u_rd_flush (
      .clk          (rd_clk),
      .rst_n        (rd_rst_n),
      .req          (rd_req),
      .ack          (rd_ack),
      .alive        (rd_alive),
      .peer_req     (wr_req),
      .peer_ack     (wr_ack),
      .peer_alive   (wr_alive),
      .peer_ptr     (wr_gray),
      .peer_ptr_sync(rd_peer_gray),
      .ready        (rd_ready),
      .clear        (rd_clear),
      .peer_reset   (rd_peer_reset),
      .drain_release(rd_drain_release),
      .draining     (rd_draining),
      .drain_final  (rd_drain_final)
  );

  // Accept a push
  assign wr_accept   = wr_ready && wr_push && (wr_free_q != '0);
  assign wr_bin_next = wr_bin + PTR_W'(wr_accept);
  assign wr_peer_bin = from_gray(wr_peer_gray);

  // Write pointers. They are not cleared by the reset itself: the flush
  // handshake clears them once the read side has stopped sampling them, or
  // keeps them for a draining read side. The enable comes from the flush
  // state alone, so the last write can fall on the first edge of a reset
  // but on none after it.
  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_bin  <= '0;
      wr_gray <= '0;
    end else if (wr_ready) begin
      wr_bin  <= wr_bin_next;
      wr_gray <= to_gray(wr_bin_next);
    end
  end

  // Count free entries, also while flushing so the count is right in the
  // first ready cycle
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_free_q <= '0;
    end else begin
      wr_free_q <= DEPTH_COUNT - (wr_bin_next - wr_peer_bin);
    end
  end

  assign wr_free = wr_ready ? wr_free_q : '0;

  // Store
  always_ff @(posedge wr_clk) begin
    if (wr_accept) begin
      storage[wr_bin[ADDR_W-1:0]] <= wr_data;
    end
  end

  // Show the head word, also while draining a write side reset
  assign rd_open = rd_ready || rd_draining;
  assign rd_valid = rd_open && (rd_gray != rd_peer_gray);
  assign rd_data = storage[rd_bin[ADDR_W-1:0]];
  assign rd_accept = rd_valid && rd_pop;
  assign rd_bin_next = rd_bin + PTR_W'(rd_accept);

  // Read pointers, cleared by the flush handshake like the write pointers
  always_ff @(posedge rd_clk) begin
    if (rd_clear) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else if (rd_open) begin
      rd_bin  <= rd_bin_next;
      rd_gray <= to_gray(rd_bin_next);
    end
  end

endmodule
