// Cross-tap latency and its limits

module ets_xtap_latency
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,

    // Times, taken in every cycle
    input ets_time_t later,
    input ets_time_t earlier,

    // Limits in ns, read two cycles later
    input logic [LIMIT_NS_W-1:0] min_ns,
    input logic [LIMIT_NS_W-1:0] max_ns,
    input logic [LIMIT_NS_W-1:0] timeout_ns,

    // L = later - earlier, two cycles after the times
    output logic                negative,
    output logic                below_min,
    output logic                above_max,
    output logic                past_timeout,
    output logic [WINDOW_W-1:0] latency_ns
);

  typedef logic signed [LAT_NS_W-1:0] lat_ns_t;

  // Whole seconds in ns, -4 to 3 s
  function automatic lat_ns_t second_ns(input logic [SEC_SPAN_W-1:0] seconds);
    case (seconds)
      3'd1: return lat_ns_t'(36'sd1_000_000_000);
      3'd2: return lat_ns_t'(36'sd2_000_000_000);
      3'd3: return lat_ns_t'(36'sd3_000_000_000);
      3'd4: return -lat_ns_t'(36'sd4_000_000_000);
      3'd5: return -lat_ns_t'(36'sd3_000_000_000);
      3'd6: return -lat_ns_t'(36'sd2_000_000_000);
      3'd7: return -lat_ns_t'(36'sd1_000_000_000);
      default: return '0;
    endcase
  endfunction

  // Stage 1: differences of the three fields
  logic        [SEC_W-1:0] sec_diff_1;
  logic signed [   NS_W:0] ns_diff_1;
  logic signed [ FRAC_W:0] frac_diff_1;

  always_ff @(posedge clk) begin
    sec_diff_1  <= later.sec - earlier.sec;
    ns_diff_1   <= $signed({1'b0, later.ns}) - $signed({1'b0, earlier.ns});
    frac_diff_1 <= $signed({1'b0, later.frac}) - $signed({1'b0, earlier.frac});
  end

  // Stage 2: whole ns, with the fraction kept apart. Seconds beyond the
  // table's span are flagged far later or far earlier.
  lat_ns_t whole_2;
  logic    far_later_2;
  logic    far_earlier_2;
  logic    frac_negative_2;
  logic    frac_positive_2;
  logic    span_fits;

  assign span_fits = (sec_diff_1[SEC_W-1:SEC_SPAN_W-1] == '0)
                  || (sec_diff_1[SEC_W-1:SEC_SPAN_W-1] == '1);

  always_ff @(posedge clk) begin
    whole_2         <= second_ns(sec_diff_1[SEC_SPAN_W-1:0]) + lat_ns_t'(ns_diff_1);
    far_later_2     <= !span_fits && !sec_diff_1[SEC_W-1];
    far_earlier_2   <= !span_fits && sec_diff_1[SEC_W-1];
    frac_negative_2 <= frac_diff_1 < 0;
    frac_positive_2 <= frac_diff_1 > 0;
  end

  // Stage 3: the fraction lies in (-1, 1) ns, so L > T exactly when the
  // whole part exceeds T, or equals it with a positive fraction
  lat_ns_t min_whole;
  lat_ns_t max_whole;
  lat_ns_t timeout_whole;

  assign min_whole     = lat_ns_t'(min_ns);
  assign max_whole     = lat_ns_t'(max_ns);
  assign timeout_whole = lat_ns_t'(timeout_ns);

  always_comb begin
    negative     = far_earlier_2 || (!far_later_2
                   && ((whole_2 < 0) || ((whole_2 == 0) && frac_negative_2)));
    below_min    = far_earlier_2 || (!far_later_2
                   && ((whole_2 < min_whole) || ((whole_2 == min_whole) && frac_negative_2)));
    above_max    = far_later_2 || (!far_earlier_2
                   && ((whole_2 > max_whole) || ((whole_2 == max_whole) && frac_positive_2)));
    past_timeout = far_later_2 || (!far_earlier_2
                   && ((whole_2 > timeout_whole) || ((whole_2 == timeout_whole) && frac_positive_2)));
    latency_ns = WINDOW_W'(whole_2 - lat_ns_t'(frac_negative_2));
  end

endmodule
