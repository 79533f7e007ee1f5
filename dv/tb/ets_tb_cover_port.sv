// Port cover points

// PORT only tells the instances apart, so that each keeps counters of its own
module ets_tb_cover_port #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic frame_seen,
    input logic alarm
);
  logic frame_before;
  logic alarm_before;

  always @(posedge clk) begin
    frame_before <= frame_seen;
    alarm_before <= alarm;
  end

  c_frame : cover property (@(posedge clk) frame_seen && !frame_before);
  c_alarm : cover property (@(posedge clk) alarm === 1'b1 && alarm_before === 1'b0);
endmodule
