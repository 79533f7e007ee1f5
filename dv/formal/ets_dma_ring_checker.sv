// Ring writer checker

module ets_dma_ring_checker
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ets_ring_cfg_t    ring_cfg   [NUM_RINGS],
    input ets_ring_status_t ring_status[NUM_RINGS],

    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic                  bvalid,
    input logic                  bready,

    input logic [STATS_EVENT_W-1:0] lost_records[NUM_RINGS][NUM_PORTS]
);

  logic [           5:0] outstanding;
  logic [RING_PTR_W-1:0] burst_bytes;
  logic [NUM_RINGS-1:0]  in_ring;
  logic [NUM_RINGS-1:0]  released;
  logic [NUM_RINGS-1:0]  calm;
  logic [NUM_RINGS-1:0]  lossless;
  logic [NUM_RINGS-1:0]  stopped_q;
  logic [NUM_RINGS-1:0]  enabled_q;
  logic [NUM_RINGS-1:0]  enable_pending;
  logic [RING_PTR_W-1:0] size        [NUM_RINGS];
  logic [RING_PTR_W-1:0] mask        [NUM_RINGS];
  logic [RING_PTR_W-1:0] offset      [NUM_RINGS];
  logic [RING_PTR_W-1:0] head_beat   [NUM_RINGS];
  logic [RING_PTR_W-1:0] room        [NUM_RINGS];
  logic [RING_PTR_W-1:0] room_q      [NUM_RINGS];
  logic [RING_PTR_W-1:0] head_q      [NUM_RINGS];
  logic [RING_PTR_W-1:0] tail_q      [NUM_RINGS];

  // Count bursts from address to response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 6'(awvalid && awready) - 6'(bvalid && bready);
    end
  end

  assign burst_bytes = (RING_PTR_W'(awlen) + 1'b1) << 6;

  // Place each burst against the rings and their released space
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assign size[r] = RING_PTR_W'(1) << ring_cfg[r].size_log2;
    assign mask[r] = size[r] - 1'b1;
    assign offset[r] = RING_PTR_W'(awaddr - ring_cfg[r].base);
    assign head_beat[r] = {ring_status[r].head[RING_PTR_W-1:6], 6'd0};
    assign room[r] = (ring_cfg[r].tail == ring_status[r].head) ? size[r]
        : ((ring_cfg[r].tail - head_beat[r]) & mask[r]);
    assign room_q[r] = (tail_q[r] == head_q[r]) ? size[r] : ((tail_q[r] - head_q[r]) & mask[r]);
    assign in_ring[r] = ring_cfg[r].enable && awaddr >= ring_cfg[r].base
        && 65'(awaddr) + 65'(burst_bytes) <= 65'(ring_cfg[r].base) + 65'(size[r]);
    assign released[r] = ((offset[r] - head_beat[r]) & mask[r]) + burst_bytes <= room[r];

    always_ff @(posedge clk) begin
      head_q[r] <= ring_status[r].head;
      tail_q[r] <= ring_cfg[r].tail;
      stopped_q[r] <= ring_status[r].stopped;
      enabled_q[r] <= ring_cfg[r].enable;
      if (!rst_n || (ring_cfg[r].enable && !enabled_q[r])) begin
        enable_pending[r] <= 1'b1;
      end else if (awvalid && awready && in_ring[r]) begin
        enable_pending[r] <= 1'b0;
      end
      if (!rst_n || !ring_cfg[r].enable) begin
        calm[r] <= 1'b0;
        lossless[r] <= 1'b1;
      end else begin
        calm[r] <= 1'b1;
        if (ring_status[r].stopped) begin
          lossless[r] <= 1'b0;
        end
      end
    end

    // Head on a unit inside the ring, moving forward within the released space.
    // The ring takes an enable only once the bursts from before a disable
    // have their responses, and then sets head to 0, so a move to 0 before
    // the first new burst and a move as the ring leaves a stop are exempt.
    a_head_align :
    assert property (@(posedge clk) disable iff (!rst_n || !ring_cfg[r].enable)
        ring_status[r].head[4:0] == 5'd0 && ring_status[r].head < size[r]);
    a_head_forward :
    assert property (@(posedge clk) disable iff (!rst_n || !ring_cfg[r].enable)
        calm[r] && !ring_status[r].stopped && !stopped_q[r] && ring_status[r].head != head_q[r]
        && !(enable_pending[r] && ring_status[r].head == '0)
        |-> ((ring_status[r].head - head_q[r]) & mask[r]) <= room_q[r]
            && ring_status[r].head != tail_q[r]);

    // Nothing lost while the ring has run without a stop
    a_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n || !ring_cfg[r].enable)
        calm[r] && lossless[r] && !ring_status[r].stopped |-> lost_records[r].sum() with (int'(item)) == 0);
  end

  // At most 16 bursts outstanding
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 6'(MAX_OUTSTANDING));

  // No burst across a 4 KB boundary
  a_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 13'(awaddr[11:0]) + 13'(burst_bytes) <= 13'd4096);

  // Every burst inside one ring and inside the space its host released
  a_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> (in_ring[0] && released[0]) || (in_ring[1] && released[1]));

endmodule
