// Reset from unknown state

`timescale 1ns / 1ps

module tb_reset_x
  import ets_pkg::*;
;

  localparam int unsigned RESET_CYCLES = 40;
  localparam int unsigned CHECK_CYCLES = 200;

  logic                                     core_clk = 1'b0;
  logic                                     core_rst_n = 1'b0;
  logic [NUM_PORTS-1:0]                     rx_clk = '0;
  logic [NUM_PORTS-1:0]                     rx_rst_n = '0;
  logic [NUM_PORTS-1:0]                     rx_valid = '0;
  logic [NUM_PORTS-1:0][     XGMII_W-1:0]   rx_data = '0;
  logic [NUM_PORTS-1:0][XGMII_CTRL_W-1:0]   rx_ctrl = '0;
  logic                                     pps_in = 1'b0;
  logic                                     pps_out;
  logic                                     irq;
  logic [NUM_PORTS-1:0]                     alarm;
  logic                                     s_axil_awready;
  logic                                     s_axil_wready;
  logic                                     s_axil_bvalid;
  logic [1:0]                               s_axil_bresp;
  logic                                     s_axil_arready;
  logic                                     s_axil_rvalid;
  logic [AXIL_DATA_W-1:0]                   s_axil_rdata;
  logic [1:0]                               s_axil_rresp;
  logic                                     m_axi_awvalid;
  logic [AXI_ID_W-1:0]                      m_axi_awid;
  logic [AXI_ADDR_W-1:0]                    m_axi_awaddr;
  logic [7:0]                               m_axi_awlen;
  logic [2:0]                               m_axi_awsize;
  logic [1:0]                               m_axi_awburst;
  logic [3:0]                               m_axi_awcache;
  logic [2:0]                               m_axi_awprot;
  logic                                     m_axi_wvalid;
  logic [AXI_DATA_W-1:0]                    m_axi_wdata;
  logic [AXI_DATA_W/8-1:0]                  m_axi_wstrb;
  logic                                     m_axi_wlast;
  logic                                     m_axi_bready;
  logic [31:0]                              control;
  int                                       unknown_cycles;

  // Clocks: core 533 MHz, receive 156.25 MHz with a skew per port
  always #0.938 core_clk = ~core_clk;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx_clock
    initial begin
      #(0.37 * p);
      forever #3.2 rx_clk[p] = ~rx_clk[p];
    end
  end

  ets_top dut (
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_n),
      .rx_valid      (rx_valid),
      .rx_data       (rx_data),
      .rx_ctrl       (rx_ctrl),
      .pps_in        (pps_in),
      .pps_out       (pps_out),
      .irq           (irq),
      .alarm         (alarm),
      .s_axil_awaddr ('0),
      .s_axil_awprot ('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr ('0),
      .s_axil_arprot ('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_bid     ('0),
      .m_axi_bresp   ('0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready)
  );

  // Gather the control outputs
  assign control = {
    pps_out, irq, alarm, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
    s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, m_axi_bready, 12'd0
  };

  initial begin
    unknown_cycles = 0;

    // Hold every reset from the unknown start
    $display("reset_x: holding resets for %0d core cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge core_clk);
    core_rst_n = 1'b1;
    rx_rst_n = '1;
    $display("reset_x: resets released at %0t", $time);

    // Check every control output in every cycle after release
    repeat (CHECK_CYCLES) begin
      @(negedge core_clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) begin
          $display("reset_x: unknown control output at %0t: %b", $time, control);
        end
      end
    end
    if (unknown_cycles != 0) begin
      $error("reset_x: FAIL, control outputs unknown in %0d of %0d cycles after reset", unknown_cycles,
             CHECK_CYCLES);
    end else begin
      $display("reset_x: PASS, every control output known in %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
