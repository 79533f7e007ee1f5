// AXI4 write channels between the block and host memory

interface ets_tb_axi_if (
    input logic clk
);
  logic         rst_n;
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;

  clocking memory_cb @(posedge clk);
    input rst_n, awid, awaddr, awlen, awsize, awburst, awvalid, wdata, wstrb, wlast, wvalid, bready;
    output awready, wready, bid, bresp, bvalid;
  endclocking
endinterface
