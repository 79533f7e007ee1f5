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

  // Add to the nanoseconds, then carry or borrow one second
  logic signed [  DELTA_W-1:0] delta;
  logic signed [    SUM_W-1:0] sum;
  logic        [NS_FRAC_W-1:0] sum_fixed;
  logic        [    SEC_W-1:0] sec_fixed;

  always_comb begin
    delta = tick ? tick_delta_q : lane_delta_q[lane];
    sum   = $signed({2'b00, now.ts.ns, now.ts.frac}) + SUM_W'(delta);
    if (sum < 0) begin
      sum_fixed = NS_FRAC_W'(sum + ONE_SECOND);
      sec_fixed = now.ts.sec - SEC_W'(1);
    end else if (sum >= $signed(ONE_SECOND)) begin
      sum_fixed = NS_FRAC_W'(sum - ONE_SECOND);
      sec_fixed = now.ts.sec + SEC_W'(1);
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
