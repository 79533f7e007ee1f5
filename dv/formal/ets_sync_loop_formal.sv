// Synchronizer integrator proof harness

module ets_sync_loop_formal
  import ets_pkg::*;
#(
    // Samples spaced as the sample bus delivers them, or in any cycle
    parameter bit SPACED = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Master time and settings
    input ets_key_t                   now,
    input logic                       step,
    input ets_offset_t                step_offset,
    input logic                       second,
    input logic          [INCR_W-1:0] rx_incr,
    input ets_sync_cfg_t              sync_cfg,

    // Receive side and its samples
    input logic           rx_rst_n,
    input logic           rx_beat,
    input logic           link_ready,
    input logic           sample_valid,
    input ets_key_t       sample_key,
    input logic     [3:0] sample_gen,
    input logic           msg_busy
);

  localparam int unsigned ACC_W = 40;
  localparam logic signed [ACC_W-1:0] LIMIT = ACC_W'(64'sd1 <<< 34);

  ets_time_if master ();

  assign master.now         = now;
  assign master.step        = step;
  assign master.step_offset = step_offset;
  assign master.second      = second;

  // verilator lint_off UNUSEDSIGNAL
  logic                      msg_send;
  logic                      msg_adjust;
  logic        [EPOCH_W-1:0] msg_epoch;
  logic        [        3:0] msg_gen;
  ets_offset_t               msg_offset;
  logic        [ INCR_W-1:0] msg_incr;
  logic                      locked;
  logic                      synced;
  // verilator lint_on UNUSEDSIGNAL

  ets_sync_loop u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .master      (master),
      .rx_incr     (rx_incr),
      .sync_cfg    (sync_cfg),
      .rx_rst_n_capture(rx_rst_n),
      .rx_beat     (rx_beat),
      .link_ready  (link_ready),
      .sample_valid(sample_valid),
      .sample_key  (sample_key),
      .sample_gen  (sample_gen),
      .msg_send    (msg_send),
      .msg_adjust  (msg_adjust),
      .msg_epoch   (msg_epoch),
      .msg_gen     (msg_gen),
      .msg_offset  (msg_offset),
      .msg_incr    (msg_incr),
      .msg_busy    (msg_busy),
      .locked      (locked),
      .synced      (synced)
  );

  // Start in reset, then let the reset come at any time
  logic reset_seen;

  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (!rst_n);
  end

  // Take samples never in consecutive cycles, as the sample bus proof shows
  logic sample_before;
  logic track_before;

  always_ff @(posedge clk) begin
    sample_before <= sample_valid;
    track_before  <= u_loop.t1_valid;
  end

  always_comb begin
    if (SPACED && reset_seen) assume (!(sample_valid && sample_before));
  end

  // Reference: the integrator as one saturating add in the cycle of the
  // tracked pair, seen a cycle later
  logic signed [ACC_W+1:0] reference_sum;
  logic signed [ACC_W-1:0] reference;
  logic signed [ACC_W-1:0] reference_q;

  assign reference_sum = {{2{reference[ACC_W-1]}}, reference}
                       + {{2{u_loop.t1_integral_step[ACC_W-1]}}, u_loop.t1_integral_step};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference   <= '0;
      reference_q <= '0;
    end else begin
      if (u_loop.t1_valid) begin
        if (reference_sum > (ACC_W + 2)'(LIMIT)) begin
          reference <= LIMIT;
        end else if (reference_sum < -(ACC_W + 2)'(LIMIT)) begin
          reference <= -LIMIT;
        end else begin
          reference <= ACC_W'(reference_sum);
        end
      end
      reference_q <= reference;
    end
  end

  // Check the spacing of tracked pairs, the split integrator against the
  // reference, and the clamp. The clamp needs no spacing.
  always_comb begin
    if (reset_seen && rst_n) begin
      if (SPACED) begin
        a_track_spacing : assert (!(u_loop.t1_valid && track_before));
        a_integral : assert (u_loop.integral == reference_q);
      end
      a_integral_bound : assert ((u_loop.integral <= LIMIT) && (u_loop.integral >= -LIMIT));
    end
  end

endmodule
