// DMA checker

module ets_dma_sva
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    awvalid,
    input logic                    awready,
    input logic [    AXI_ID_W-1:0] awid,
    input logic [  AXI_ADDR_W-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic [             2:0] awsize,
    input logic [             1:0] awburst,
    input logic                    wvalid,
    input logic                    wready,
    input logic [  AXI_DATA_W-1:0] wdata,
    input logic [AXI_DATA_W/8-1:0] wstrb,
    input logic                    wlast,
    input logic                    bvalid,
    input logic                    bready,
    input logic [             4:0] viol_outstanding,

    // Held beats: record inputs and write registers
    input logic       capture_held,
    input logic       capture_spare,
    input logic       violation_held,
    input logic       violation_spare,
    input logic [1:0] write_held,

    // Coalescing timer of each ring: flag, count and setting
    input logic [1:0]       timer_fire,
    input logic [1:0][31:0] commit_timer,
    input logic [1:0][31:0] coalesce_timer
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  logic [7:0] length_queue[MAX_OUTSTANDING];
  logic [4:0] queue_head;
  logic [4:0] queue_tail;
  logic [5:0] addressed;
  logic [7:0] beat;
  logic [5:0] outstanding;

  // Remember burst lengths in address order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head <= '0;
      queue_tail <= '0;
      addressed <= '0;
      beat <= '0;
      outstanding <= '0;
    end else begin
      if (awvalid && awready) begin
        length_queue[queue_tail[3:0]] <= awlen;
        queue_tail <= queue_tail + 1'b1;
      end
      if (wvalid && wready) begin
        beat <= wlast ? '0 : beat + 1'b1;
        if (wlast) begin
          queue_head <= queue_head + 1'b1;
        end
      end
      addressed   <= addressed + 6'(awvalid && awready) - 6'(wvalid && wready && wlast);
      outstanding <= outstanding + 6'(awvalid && awready) - 6'(bvalid && bready);
    end
  end

  // Valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ));

  // Bursts: 64-byte INCR beats, one ID, inside one 1 KB block
  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awsize == 3'd6 && awburst == 2'b01 && awid == AXI_ID
      && awaddr[5:0] == '0 && awlen <= 8'(BURST_BEATS - 1)
      && 32'(awaddr[9:6]) + 32'(awlen) < BURST_BEATS);

  // Data follows its address, and WLAST closes the burst on its last beat
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> addressed != '0);
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> wlast == (beat == length_queue[queue_head[3:0]]));

  // At most 16 bursts outstanding, at most four of them violations
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 6'(MAX_OUTSTANDING));
  a_violation_slots :
  assert property (@(posedge clk) disable iff (!rst_n) viol_outstanding <= 5'(VIOL_MAX_SLOTS));

  // A spare beat is only ever held behind a working one
  a_capture_spare :
  assert property (@(posedge clk) disable iff (!rst_n) capture_spare |-> capture_held);
  a_violation_spare :
  assert property (@(posedge clk) disable iff (!rst_n) violation_spare |-> violation_held);

  // The two write registers and the read in flight never overflow
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) write_held <= 2'd2);

  // The early timer flag equals the compare it replaces
  for (genvar r = 0; r < 2; r++) begin : g_timer
    a_timer_fire :
    assert property (@(posedge clk) disable iff (!rst_n)
        timer_fire[r] == (coalesce_timer[r] != '0 && commit_timer[r] >= coalesce_timer[r]));
  end

  // No response without a burst
  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> outstanding != '0);

endmodule
