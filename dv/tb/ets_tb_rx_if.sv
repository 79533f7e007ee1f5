// Receive tap of one port

interface ets_tb_rx_if (
    input logic clk
);
  logic        rst_n;
  logic        valid;
  logic [63:0] data;
  logic [ 7:0] ctrl;

  // Sample and drive on the rising edge, race-free in every simulator
  clocking pcs_cb @(posedge clk);
    input rst_n;
    output valid, data, ctrl;
  endclocking
endinterface
