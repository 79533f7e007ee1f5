// Cross-tap matched latency

module ets_xtap_value
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,

    // Stamps of a match, later minus earlier between 0 and the timeout
    input ets_time_t later,
    input ets_time_t earlier,

    // floor(later - earlier) in ns, two cycles later
    output logic [WINDOW_W-1:0] latency_ns
);

  typedef logic signed [LAT_NS_W-1:0] lat_ns_t;

  // Whole seconds in ns. A match spans less than 2^31 ns, so the seconds
  // differ by 0 to 3 and their low bits are enough.
  function automatic lat_ns_t second_ns(input logic [1:0] seconds);
    case (seconds)
      2'd1: return lat_ns_t'(36'sd1_000_000_000);
      2'd2: return lat_ns_t'(36'sd2_000_000_000);
      2'd3: return lat_ns_t'(36'sd3_000_000_000);
      default: return '0;
    endcase
  endfunction

  // Stage 1: differences of the three fields
  logic        [   1:0] sec_diff_1;
  logic signed [NS_W:0] ns_diff_1;
  logic                 borrow_1;

  always_ff @(posedge clk) begin
    sec_diff_1 <= later.sec[1:0] - earlier.sec[1:0];
    ns_diff_1  <= $signed({1'b0, later.ns}) - $signed({1'b0, earlier.ns});
    borrow_1   <= later.frac < earlier.frac;
  end

  // Stage 2: whole ns, less one when the fraction borrows
  always_ff @(posedge clk) begin
    latency_ns <= WINDOW_W'(second_ns(sec_diff_1) + lat_ns_t'(ns_diff_1) - lat_ns_t'(borrow_1));
  end

endmodule
