// Cross-tap match bounds

module ets_xtap_bounds
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,

    // Frame of the pair, taken in the cycle after its grant
    input logic      sink,
    input ets_time_t stamp,

    // Limits in ns, stable while a frame is in flight
    input logic [LIMIT_NS_W-1:0] min_ns,
    input logic [LIMIT_NS_W-1:0] max_ns,
    input logic [LIMIT_NS_W-1:0] timeout_ns,

    // Bounds on the other frame's stamp, two cycles later
    output ets_xbounds_t bounds
);

  localparam int unsigned NUM_SHIFTS = 3;
  localparam int unsigned SHIFT_WINDOW = 0;
  localparam int unsigned SHIFT_BELOW = 1;
  localparam int unsigned SHIFT_ABOVE = 2;
  localparam int signed CARRY_LOW = -3;
  localparam int unsigned NUM_CARRIES = 7;

  typedef logic signed [SHIFTED_NS_W-1:0] shifted_t;

  localparam shifted_t SECOND = shifted_t'(1_000_000_000);

  // Stage 1: nanoseconds moved by each limit, and the seconds with each
  // carry. A sink frame bounds its source from below, a source frame
  // bounds its kept sink from above.
  logic                        sink_1;
  ets_time_t                   stamp_1;
  shifted_t                    shifted_1[ NUM_SHIFTS];
  logic      [ LIMIT_NS_W-1:0] distance [ NUM_SHIFTS];
  logic      [BOUND_SEC_W-1:0] second_1 [NUM_CARRIES];

  assign distance[SHIFT_WINDOW] = timeout_ns;
  assign distance[SHIFT_BELOW]  = sink ? max_ns : min_ns;
  assign distance[SHIFT_ABOVE]  = sink ? min_ns : max_ns;

  always_ff @(posedge clk) begin
    sink_1  <= sink;
    stamp_1 <= stamp;
    for (int i = 0; i < NUM_SHIFTS; i++) begin
      if (sink) begin
        shifted_1[i] <= shifted_t'(stamp.ns) - shifted_t'(distance[i]);
      end else begin
        shifted_1[i] <= shifted_t'(stamp.ns) + shifted_t'(distance[i]);
      end
    end
    for (int c = 0; c < NUM_CARRIES; c++) begin
      second_1[c] <= {2'b00, stamp.sec} + BOUND_SEC_W'(c + CARRY_LOW);
    end
  end

  // Stage 2: seconds carried, -3 to 3, and the nanoseconds left
  ets_xbound_t moved  [NUM_SHIFTS];
  ets_xbound_t origin;

  always_comb begin
    origin.sec  = {2'b00, stamp_1.sec};
    origin.ns   = stamp_1.ns;
    origin.frac = stamp_1.frac;
    for (int i = 0; i < NUM_SHIFTS; i++) begin
      moved[i].sec  = second_1[0];
      moved[i].ns   = NS_W'(shifted_1[i] - shifted_t'(CARRY_LOW) * SECOND);
      moved[i].frac = stamp_1.frac;
      for (int c = 1; c < NUM_CARRIES; c++) begin
        if (shifted_1[i] >= shifted_t'(c + CARRY_LOW) * SECOND) begin
          moved[i].sec = second_1[c];
          moved[i].ns  = NS_W'(shifted_1[i] - shifted_t'(c + CARRY_LOW) * SECOND);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    bounds.low   <= sink_1 ? moved[SHIFT_WINDOW] : origin;
    bounds.high  <= sink_1 ? origin : moved[SHIFT_WINDOW];
    bounds.below <= moved[SHIFT_BELOW];
    bounds.above <= moved[SHIFT_ABOVE];
  end

endmodule
