// DMA ring writer proof harness

module ets_dma_formal
  import ets_pkg::*;
#(
    parameter int unsigned SIZE_LOG2 = 11,
    parameter int unsigned BLOCK_LOG2 = 10,
    parameter int unsigned PORTS = NUM_PORTS,
    parameter int unsigned OUTSTANDING = MAX_OUTSTANDING,
    parameter int unsigned QUIET_CYCLES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cap_valid,
    input logic [    PORT_W-1:0] cap_port,
    input logic                  awready,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bresp_error,
    input logic                  tail_move,
    input logic [RING_PTR_W-1:0] tail_step,
    input logic [          15:0] flush_timeout,
    input logic [          15:0] coalesce_count
);

  localparam logic [RING_PTR_W-1:0] SIZE = RING_PTR_W'(1) << SIZE_LOG2;
  localparam logic [RING_PTR_W-1:0] MASK = SIZE - 1'b1;
  localparam int unsigned BEAT_BYTES = LINE_W / 8;
  localparam int unsigned COUNT_W = 16;

  // A ring that holds every outstanding burst is too large to wrap in a
  // cover run, so each size covers one of the two
  localparam bit HOLDS_ALL = SIZE_LOG2 > BLOCK_LOG2 + $clog2(OUTSTANDING);

  ets_cfg_if cfg ();
  ets_record_if capture ();
  ets_record_if violation ();

  logic                    awvalid;
  logic [    AXI_ID_W-1:0] awid;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic [             3:0] awcache;
  logic [             2:0] awprot;
  logic                    wvalid;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    bready;
  logic [STATS_EVENT_W-1:0] lost_records[NUM_RINGS][NUM_PORTS];

  ets_dma #(
      .BLOCK_LOG2 (BLOCK_LOG2),
      .OUTSTANDING(OUTSTANDING)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg.dma),
      .capture      (capture.sink),
      .violation    (violation.sink),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    ('0),
      .m_axi_bresp  (bresp_error ? 2'b10 : 2'b00),
      .lost_records (lost_records)
  );

  // Harness state
  logic                  reset_seen;
  logic [RING_PTR_W-1:0] tail;
  logic [RING_PTR_W-1:0] head;
  logic [RING_PTR_W-1:0] head_q;
  logic [RING_PTR_W-1:0] tail_q;
  logic                  stopped;
  logic [           5:0] aw_count;
  logic [           5:0] wlast_count;
  logic [           5:0] issued;
  logic [   COUNT_W-1:0] accepted;
  logic [   COUNT_W-1:0] committed;
  logic [   COUNT_W-1:0] lost;
  logic [   COUNT_W-1:0] lost_now;
  logic                  ever_stopped;
  logic [           3:0] quiet;
  logic [           1:0] accepted_recent;
  logic                  taken;
  logic [RING_PTR_W-1:0] burst_bytes;
  logic [RING_PTR_W-1:0] burst_offset;
  logic [RING_PTR_W-1:0] head_beat;
  logic [RING_PTR_W-1:0] room;
  logic [RING_PTR_W-1:0] head_step;
  logic [RING_PTR_W-1:0] room_q;
  ets_rec_word0_t        word0;
  logic [          15:0] flush_setting;
  logic [          15:0] coalesce_setting;

  // Start in reset, then run without one
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  always_comb begin
    assume (rst_n == reset_seen);
  end

  // Capture ring on at base 0, violation ring off, no restart
  always_comb begin
    cfg.ring[RING_CAPTURE] = '0;
    cfg.ring[RING_CAPTURE].enable = 1'b1;
    cfg.ring[RING_CAPTURE].size_log2 = RING_LOG2_W'(SIZE_LOG2);
    cfg.ring[RING_CAPTURE].tail = tail;
    cfg.ring[RING_CAPTURE].coalesce_count = coalesce_setting;
    cfg.ring[RING_CAPTURE].flush_timeout = flush_setting;
    cfg.ring[RING_VIOLATION] = '0;
    cfg.ring_restart = '0;
  end

  // Keep the settings chosen in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_setting <= flush_timeout;
      coalesce_setting <= coalesce_count;
    end
  end

  assign head = cfg.ring_status[RING_CAPTURE].head;
  assign stopped = cfg.ring_status[RING_CAPTURE].stopped;

  // Host: read up to head and move the tail forward in 32-byte steps
  always_comb begin
    assume (tail_step[4:0] == 5'd0);
    if (tail_move) begin
      assume (tail_step <= ((head - tail) & MASK));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
    end else if (tail_move) begin
      tail <= (tail + tail_step) & MASK;
    end
  end

  // Record source: one-beat capture records that keep the read-side fit rule
  always_comb begin
    word0 = '0;
    word0.rec_type = REC_CAPTURE;
    word0.units = UNITS_W'(2);
    word0.port = cap_port;
  end

  assign capture.valid = cap_valid;
  assign capture.data = LINE_W'(word0);
  assign capture.first = 1'b1;
  assign capture.last = 1'b1;
  assign capture.unit_count = UNITS_W'(2);
  assign capture.port = cap_port;
  assign violation.valid = 1'b0;
  assign violation.data = '0;
  assign violation.first = 1'b0;
  assign violation.last = 1'b0;
  assign violation.unit_count = '0;
  assign violation.port = '0;
  assign taken = capture.valid && capture.ready;

  always_comb begin
    assume (32'(cap_port) < PORTS);
    if (cap_valid) begin
      assume (!capture.stopped);
      assume (RING_PTR_W'(BEAT_BYTES) * (1 + accepted_recent[0] + accepted_recent[1]) <= capture.free_bytes);
    end
  end

  // Memory: responses only for bursts whose last beat has gone
  always_comb begin
    if (bvalid) begin
      assume (wlast_count != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      wlast_count <= '0;
      issued <= '0;
    end else begin
      aw_count <= aw_count + 6'(awvalid && awready) - 6'(bvalid && bready);
      wlast_count <= wlast_count + 6'(wvalid && wready && wlast) - 6'(bvalid && bready);
      issued <= issued + 6'(awvalid && awready);
    end
  end

  // Count records taken, committed and reported lost
  always_comb begin
    lost_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lost_now = lost_now + COUNT_W'(lost_records[RING_CAPTURE][p]);
    end
  end

  assign head_step = (head - head_q) & MASK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
      committed <= '0;
      lost <= '0;
      ever_stopped <= 1'b0;
      quiet <= '0;
      accepted_recent <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      accepted <= accepted + COUNT_W'(taken);
      committed <= committed + COUNT_W'(head_step >> 6);
      lost <= lost + lost_now;
      ever_stopped <= ever_stopped || stopped;
      accepted_recent <= {accepted_recent[0], taken};
      head_q <= head;
      tail_q <= tail;
      if (stopped && aw_count == '0 && !taken && !cap_valid) begin
        quiet <= (quiet == 4'hf) ? quiet : quiet + 1'b1;
      end else begin
        quiet <= '0;
      end
    end
  end

  // Burst against the ring and the space the host has released
  assign burst_bytes = (RING_PTR_W'(awlen) + 1'b1) << 6;
  assign burst_offset = RING_PTR_W'(awaddr) & MASK;
  assign head_beat = {head[RING_PTR_W-1:6], 6'd0};
  assign room = (tail == head) ? SIZE : ((tail - head_beat) & MASK);
  assign room_q = (tail_q == head_q) ? SIZE : ((tail_q - head_q) & MASK);

  always_ff @(posedge clk) begin
    if (reset_seen && rst_n) begin
      a_outstanding : assert (aw_count <= 6'(OUTSTANDING));
      if (awvalid) begin
        a_size : assert (awsize == 3'd6 && awburst == 2'b01);
        a_4k : assert ({1'b0, awaddr[11:0]} + 13'(burst_bytes) <= 13'd4096);
        a_ring : assert (awaddr < AXI_ADDR_W'(SIZE) && 33'(burst_offset) + 33'(burst_bytes) <= 33'(SIZE));
        a_released : assert (((burst_offset - head_beat) & MASK) + burst_bytes <= room);
      end
      a_head_align : assert (head[5:0] == 6'd0 && head < SIZE);
      if (head != head_q) begin
        a_head_forward : assert (head_step <= room_q && head != tail_q);
      end
      a_lost_bound : assert (committed + lost <= accepted);
      if (!ever_stopped && !stopped) begin
        a_no_loss : assert (lost == '0);
      end
      if (quiet >= 4'(QUIET_CYCLES)) begin
        a_loss_exact : assert (committed + lost == accepted);
      end

      // Reach a burst, a commit, a stop with losses and the exact count
      c_burst : cover (awvalid && awready);
      c_commit : cover (head != head_q);
      c_stop_lost : cover (stopped && lost != '0);
      c_quiet : cover (quiet >= 4'(QUIET_CYCLES) && lost != '0);
      if (HOLDS_ALL) begin
        c_outstanding : cover (aw_count == 6'(OUTSTANDING));
      end else begin
        c_wrap : cover (head != head_q && head < head_q);
      end
    end
  end

endmodule
