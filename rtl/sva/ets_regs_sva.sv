// Register block AXI4-Lite checker

module ets_regs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp
);

  localparam int unsigned COUNT_W = 8;

  logic [COUNT_W-1:0] aw_pending;
  logic [COUNT_W-1:0] w_pending;
  logic [COUNT_W-1:0] ar_pending;
  logic               aw_taken;
  logic               w_taken;
  logic               b_taken;
  logic               ar_taken;
  logic               r_taken;

  assign aw_taken = s_axil_awvalid && s_axil_awready;
  assign w_taken  = s_axil_wvalid && s_axil_wready;
  assign b_taken  = s_axil_bvalid && s_axil_bready;
  assign ar_taken = s_axil_arvalid && s_axil_arready;
  assign r_taken  = s_axil_rvalid && s_axil_rready;

  // Count requests not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= '0;
      w_pending  <= '0;
      ar_pending <= '0;
    end else begin
      aw_pending <= aw_pending + COUNT_W'(aw_taken) - COUNT_W'(b_taken);
      w_pending  <= w_pending + COUNT_W'(w_taken) - COUNT_W'(b_taken);
      ar_pending <= ar_pending + COUNT_W'(ar_taken) - COUNT_W'(r_taken);
    end
  end

  // Master side: valid held until ready, payload stable
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("write address dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("write data dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("read address dropped or changed before it was taken");

  // Slave side: valid held until ready, payload stable
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response dropped or changed before it was taken");

  // One response per request, and no write response before both halves
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> (aw_pending != '0) && (w_pending != '0))
  else $error("write response without both address and data");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> (ar_pending != '0))
  else $error("read response without a request");

  // Nothing accepted or offered in reset
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("ready while in reset");

  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("response while in reset");

endmodule
