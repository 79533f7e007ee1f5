// Cross-tap untracked join proof checker

module ets_xtap_untracked_check
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 end_valid,
    input logic [   PORT_W-1:0] end_port,
    input logic [NUM_PAIRS-1:0] pair_untracked,
    input logic [   PORT_W-1:0] pair_untracked_port[NUM_PAIRS],
    input logic [NUM_PORTS-1:0] untracked
);

  logic                    reset_seen;
  logic [XTAP_LATENCY-1:0] taken_valid;
  logic [      PORT_W-1:0] taken_port  [XTAP_LATENCY];
  logic                    frame_valid;
  logic [      PORT_W-1:0] frame_port;

  // Start in reset, then let the reset come at any time
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (!rst_n);
  end

  // Keep the end descriptors granted in the last XTAP_LATENCY cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= '0;
    end else begin
      taken_valid <= {taken_valid[XTAP_LATENCY-2:0], end_valid};
    end
  end

  always_ff @(posedge clk) begin
    taken_port[0] <= end_port;
    for (int i = 1; i < XTAP_LATENCY; i++) begin
      taken_port[i] <= taken_port[i-1];
    end
  end

  assign frame_valid = taken_valid[XTAP_LATENCY-1];
  assign frame_port  = taken_port[XTAP_LATENCY-1];

  // Every pair's event belongs to the one frame granted XTAP_LATENCY
  // cycles earlier, so the join marks that frame's port alone, once
  for (genvar k = 0; k < NUM_PAIRS; k++) begin : g_pair
    always_comb begin
      if (reset_seen && pair_untracked[k]) begin
        a_pair_frame : assert (frame_valid && (pair_untracked_port[k] == frame_port));
      end
    end
  end

  always_comb begin
    if (reset_seen) begin
      a_join : assert (untracked == ((|pair_untracked) ? (NUM_PORTS'(1) << frame_port) : '0));
    end
  end

endmodule
