// Register window checker

module ets_regs_window_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       read_fire,
    input logic       read_in_window,
    input logic       late_pending,
    input logic [2:0] write_pulses,
    input logic [2:0] read_pulses
);

  // A window read waits exactly one cycle and holds off the next read
  assert property (@(posedge clk) disable iff (!rst_n) read_fire && read_in_window |=> late_pending)
  else $error("window read not answered from the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n) late_pending |-> !read_fire)
  else $error("read taken while a window read waits for its data");

  assert property (@(posedge clk) disable iff (!rst_n) late_pending |-> $past(
      read_fire && read_in_window
  ))
  else $error("window read wait without a window read");

  // At most one unit sees an access
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_pulses))
  else $error("write pulsed in more than one window");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_pulses))
  else $error("read pulsed in more than one window");

  assert property (@(posedge clk) disable iff (!rst_n)
      (read_pulses != '0) |-> read_fire && read_in_window)
  else $error("window read pulse without a read");

endmodule
