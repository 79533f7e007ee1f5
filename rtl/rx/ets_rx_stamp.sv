// SFD and tick timestamp

module ets_rx_stamp
  import ets_pkg::*;
  import ets_rx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       load,
    input  logic     [BYTE_TIME_W-1:0] byte_time,
    input  logic     [  LATENCY_W-1:0] phy_latency,
    input  logic                       tick,
    input  logic     [     LANE_W-1:0] lane,
    input  ets_key_t                   now,
    output ets_key_t                   stamp
);

  localparam int unsigned NS_FRAC_W = NS_W + FRAC_W;
  localparam int unsigned SUM_W = NS_FRAC_W + 2;
  localparam logic [SUM_W-1:0] ONE_SECOND = SUM_W'(64'(NS_PER_SEC) << FRAC_W);

  // Lane offsets less PHY latency, one per lane and one for ticks
  logic signed [DELTA_W-1:0] lane_delta_q [LANES];
  logic signed [DELTA_W-1:0] tick_delta_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < LANES; index++) lane_delta_q[index] <= '0;
      tick_delta_q <= '0;
    end else if (load) begin
      for (int index = 0; index < LANES; index++) begin
        lane_delta_q[index] <= DELTA_W'(index) * DELTA_W'(byte_time) - DELTA_W'(phy_latency);
      end
      tick_delta_q <= DELTA_W'(byte_time) - (DELTA_W'(byte_time) <<< 3) - DELTA_W'(phy_latency);
    end
  end

  // Add to the nanoseconds, and carry or borrow one second
  // The sums with a second added and taken away are formed beside the plain
  // sum, and the plain sum's sign and the lower sum's sign only select among
  // them, so no adder follows another on the way from the tick or the lane.
  logic signed [  DELTA_W-1:0] delta;
  logic signed [    SUM_W-1:0] base;
  logic signed [  NS_FRAC_W:0] sum;
  logic        [NS_FRAC_W-1:0] sum_up;
  logic signed [  NS_FRAC_W:0] sum_down;
  logic        [    SEC_W-1:0] sec_before;
  logic        [    SEC_W-1:0] sec_after;
  logic        [NS_FRAC_W-1:0] sum_fixed;
  logic        [    SEC_W-1:0] sec_fixed;

  always_comb begin
    delta      = tick ? tick_delta_q : lane_delta_q[lane];
    base       = $signed({2'b00, now.ts.ns, now.ts.frac});
    sum        = (NS_FRAC_W + 1)'(base + SUM_W'(delta));
    sum_up     = NS_FRAC_W'(base + SUM_W'(delta) + ONE_SECOND);
    sum_down   = (NS_FRAC_W + 1)'(base + SUM_W'(delta) - ONE_SECOND);
    sec_before = now.ts.sec - SEC_W'(1);
    sec_after  = now.ts.sec + SEC_W'(1);
    if (sum < 0) begin
      sum_fixed = sum_up;
      sec_fixed = sec_before;
    end else if (sum_down >= 0) begin
      sum_fixed = NS_FRAC_W'(sum_down);
      sec_fixed = sec_after;
    end else begin
      sum_fixed = NS_FRAC_W'(sum);
      sec_fixed = now.ts.sec;
    end
    stamp.epoch   = now.epoch;
    stamp.ts.sec  = sec_fixed;
    stamp.ts.ns   = sum_fixed[FRAC_W+:NS_W];
    stamp.ts.frac = sum_fixed[FRAC_W-1:0];
  end

endmodule
