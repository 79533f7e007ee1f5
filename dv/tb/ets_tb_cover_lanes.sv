// Lane cover points

// INDEX only tells the instances apart, so that each keeps counters of its own
module ets_tb_cover_lanes #(
    parameter int INDEX = 0
) (
    input logic clk,
    input logic [7:0] seen
);
  logic [7:0] seen_before;

  always @(posedge clk) seen_before <= seen;

  c_lane_0 : cover property (@(posedge clk) seen[0] && !seen_before[0]);
  c_lane_1 : cover property (@(posedge clk) seen[1] && !seen_before[1]);
  c_lane_2 : cover property (@(posedge clk) seen[2] && !seen_before[2]);
  c_lane_3 : cover property (@(posedge clk) seen[3] && !seen_before[3]);
  c_lane_4 : cover property (@(posedge clk) seen[4] && !seen_before[4]);
  c_lane_5 : cover property (@(posedge clk) seen[5] && !seen_before[5]);
  c_lane_6 : cover property (@(posedge clk) seen[6] && !seen_before[6]);
  c_lane_7 : cover property (@(posedge clk) seen[7] && !seen_before[7]);
endmodule
