// Register block

module ets_regs
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    // The byte offset within a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    // Protection attributes do not change access to any register
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    ets_cfg_if.regs cfg,

    // Unit register windows
    ets_regwin_if.regs stream_win,
    ets_regwin_if.regs xtap_win,
    ets_regwin_if.regs stats_win,

    output logic irq
);

  localparam int unsigned WORD_W = AXIL_DATA_W;
  localparam int unsigned STRB_W = AXIL_DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Address regions
  localparam logic [5:0] REGION_GLOBAL = 6'h00;
  localparam logic [5:0] REGION_PORT = 6'h04;
  localparam logic [5:0] REGION_SCHED = 6'h08;

  // Unit windows, 1 KB each from 0x3000
  localparam int unsigned NUM_WINDOWS = 3;
  localparam int unsigned WINDOW_INDEX_W = 2;
  localparam logic [3:0] WINDOW_AREA = 4'h3;
  localparam logic [WINDOW_INDEX_W-1:0] WINDOW_STREAM = 2'd0;
  localparam logic [WINDOW_INDEX_W-1:0] WINDOW_XTAP = 2'd1;
  localparam logic [WINDOW_INDEX_W-1:0] WINDOW_STATS = 2'd2;

  // Global region offsets
  localparam logic [9:0] OFF_ID = 10'h000;
  localparam logic [9:0] OFF_VERSION = 10'h004;
  localparam logic [9:0] OFF_SCRATCH = 10'h008;
  localparam logic [9:0] OFF_FEATURES = 10'h00C;
  localparam logic [9:0] OFF_IRQ_RAW = 10'h010;
  localparam logic [9:0] OFF_IRQ_STATUS = 10'h014;
  localparam logic [9:0] OFF_IRQ_ENABLE = 10'h018;
  localparam logic [9:0] OFF_PORT_EVENTS = 10'h01C;
  localparam logic [9:0] OFF_TB_INCR_LO = 10'h100;
  localparam logic [9:0] OFF_TB_INCR_HI = 10'h104;
  localparam logic [9:0] OFF_TB_STEP_FRAC = 10'h108;
  localparam logic [9:0] OFF_TB_STEP_NS = 10'h10C;
  localparam logic [9:0] OFF_TB_STEP_SEC_LO = 10'h110;
  localparam logic [9:0] OFF_TB_STEP_SEC_HI = 10'h114;
  localparam logic [9:0] OFF_TB_PPS_WIDTH = 10'h118;
  localparam logic [9:0] OFF_TB_CMD = 10'h11C;
  localparam logic [9:0] OFF_TB_STATUS = 10'h120;
  localparam logic [9:0] OFF_TB_CAPT_FRAC = 10'h130;
  localparam logic [9:0] OFF_TB_CAPT_NS = 10'h134;
  localparam logic [9:0] OFF_TB_CAPT_SEC_LO = 10'h138;
  localparam logic [9:0] OFF_TB_CAPT_SEC_HI = 10'h13C;
  localparam logic [9:0] OFF_TB_PPS_FRAC = 10'h140;
  localparam logic [9:0] OFF_TB_PPS_NS = 10'h144;
  localparam logic [9:0] OFF_TB_PPS_SEC_LO = 10'h148;
  localparam logic [9:0] OFF_TB_PPS_SEC_HI = 10'h14C;
  localparam logic [9:0] OFF_SYNC_GAINS = 10'h180;
  localparam logic [9:0] OFF_SYNC_JAM = 10'h184;
  localparam logic [9:0] OFF_SYNC_LOCK = 10'h188;
  localparam logic [9:0] OFF_SYNC_CAL = 10'h18C;
  localparam logic [9:0] OFF_SYNC_CMD = 10'h190;
  localparam logic [9:0] OFF_ALARM_HOLD = 10'h200;
  localparam logic [9:0] OFF_ALARM_CLEAR = 10'h204;
  localparam logic [9:0] OFF_ALARM_STATE = 10'h208;
  localparam logic [9:0] OFF_TRIG_CTRL = 10'h280;
  localparam logic [9:0] OFF_TRIG_COUNT = 10'h284;
  localparam logic [9:0] OFF_TRIG_CMD = 10'h288;
  localparam logic [9:0] OFF_TRIG_STATUS = 10'h28C;

  // Ring offsets, from 0x300 with a stride of 0x40
  localparam logic [3:0] RING_REGION = 4'hC;
  localparam logic [5:0] OFF_RING_CTRL = 6'h00;
  localparam logic [5:0] OFF_RING_BASE_LO = 6'h04;
  localparam logic [5:0] OFF_RING_BASE_HI = 6'h08;
  localparam logic [5:0] OFF_RING_COALESCE = 6'h0C;
  localparam logic [5:0] OFF_RING_TIMER = 6'h10;
  localparam logic [5:0] OFF_RING_TAIL = 6'h14;
  localparam logic [5:0] OFF_RING_CMD = 6'h18;
  localparam logic [5:0] OFF_RING_HEAD = 6'h1C;
  localparam logic [5:0] OFF_RING_STATUS = 6'h20;

  // Port offsets, stride 0x80
  localparam logic [6:0] OFF_PORT_CTRL = 7'h00;
  localparam logic [6:0] OFF_PORT_BYTE_TIME = 7'h04;
  localparam logic [6:0] OFF_PORT_PHY_LATENCY = 7'h08;
  localparam logic [6:0] OFF_PORT_SNAP = 7'h0C;
  localparam logic [6:0] OFF_PORT_JABBER = 7'h10;
  localparam logic [6:0] OFF_PORT_PCP_CLASS = 7'h14;
  localparam logic [6:0] OFF_PORT_TICK = 7'h18;
  localparam logic [6:0] OFF_PORT_DOWN_TIMEOUT = 7'h1C;
  localparam logic [6:0] OFF_PORT_RX_INCR_LO = 7'h20;
  localparam logic [6:0] OFF_PORT_RX_INCR_HI = 7'h24;
  localparam logic [6:0] OFF_PORT_GUARD_01 = 7'h28;
  localparam logic [6:0] OFF_PORT_GUARD_23 = 7'h2C;
  localparam logic [6:0] OFF_PORT_GUARD_45 = 7'h30;
  localparam logic [6:0] OFF_PORT_GUARD_67 = 7'h34;
  localparam logic [6:0] OFF_PORT_CMD = 7'h38;
  localparam logic [6:0] OFF_PORT_STATUS = 7'h3C;

  // Schedule offsets, stride 0x80
  localparam logic [6:0] OFF_SCHED_BASE_FRAC = 7'h00;
  localparam logic [6:0] OFF_SCHED_BASE_NS = 7'h04;
  localparam logic [6:0] OFF_SCHED_BASE_SEC_LO = 7'h08;
  localparam logic [6:0] OFF_SCHED_BASE_SEC_HI = 7'h0C;
  localparam logic [6:0] OFF_SCHED_NUMERATOR = 7'h10;
  localparam logic [6:0] OFF_SCHED_DENOMINATOR = 7'h14;
  localparam logic [6:0] OFF_SCHED_CHANGE_FRAC = 7'h18;
  localparam logic [6:0] OFF_SCHED_CHANGE_NS = 7'h1C;
  localparam logic [6:0] OFF_SCHED_CHANGE_SEC_LO = 7'h20;
  localparam logic [6:0] OFF_SCHED_CHANGE_SEC_HI = 7'h24;
  localparam logic [6:0] OFF_SCHED_LENGTH = 7'h28;
  localparam logic [6:0] OFF_SCHED_CMD = 7'h2C;
  localparam logic [6:0] OFF_SCHED_STATUS = 7'h30;
  localparam logic [6:0] OFF_SCHED_OPER_CYCLE = 7'h34;
  localparam logic [6:0] OFF_GCL_ENTRY = 7'h38;
  localparam logic [6:0] OFF_GCL_INTERVAL = 7'h3C;

  // Constant and reset values
  localparam logic [WORD_W-1:0] BLOCK_ID = 32'h4554_534E;
  localparam logic [WORD_W-1:0] BLOCK_VERSION = 32'h0001_0000;
  localparam logic [WORD_W-1:0] BLOCK_FEATURES = {16'(GCL_DEPTH), 8'(NUM_CLASSES), 8'(NUM_PORTS)};
  localparam logic [NS_W-1:0] PPS_WIDTH_RESET = NS_W'(100_000_000);
  localparam logic [31:0] ALARM_HOLD_RESET = 32'd533_333;
  localparam logic [31:0] DOWN_TIMEOUT_RESET = 32'd533_333;
  localparam logic [SNAP_W-1:0] SNAP_RESET = SNAP_W'(128);
  localparam logic [LEN_W-1:0] JABBER_RESET = LEN_W'(9600);
  localparam logic [TICK_W-1:0] TICK_RESET = TICK_W'(16);
  localparam logic [NUM_CLASSES*CLASS_W-1:0] PCP_CLASS_RESET = 24'hFA_C688;

  localparam ets_sync_cfg_t SYNC_RESET = '{
      kp_shift: 5'd12,
      ki_shift: 5'd18,
      jam_threshold: 32'h0040_0000,
      lock_threshold: 32'h0001_4000,
      lock_count: 8'd32,
      calibration: 16'd2359
  };

  localparam ets_port_cfg_t PORT_RESET = '{
      enable: 1'b0,
      byte_time: BYTE_TIME_10G,
      phy_latency: '0,
      snap_len: SNAP_RESET,
      jabber_limit: JABBER_RESET,
      pcp_class: PCP_CLASS_RESET,
      default_pcp: '0,
      key_mode: MODE_L2,
      tick_interval: TICK_RESET,
      down_timeout: DOWN_TIMEOUT_RESET,
      guard: '0,
      rx_incr: RX_INCR_NOMINAL
  };

  localparam ets_ring_cfg_t RING_RESET = '{
      enable: 1'b0,
      base: '0,
      size_log2: RING_LOG2_W'(16),
      tail: '0,
      coalesce_count: 16'd64,
      coalesce_timer: 32'd53_300,
      flush_timeout: 16'd512
  };

  // Channel buffers. The two low address bits are dropped on entry.
  logic                   aw_valid;
  logic [AXIL_ADDR_W-1:0] aw_addr;
  logic                   w_valid;
  logic [     WORD_W-1:0] w_data;
  logic [     STRB_W-1:0] w_strb;
  logic                   ar_valid;
  logic [AXIL_ADDR_W-1:0] ar_addr;
  logic                   write_fire;
  logic                   read_fire;

  ets_regs_skid #(
      .WIDTH(AXIL_ADDR_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_awvalid),
      .in_ready (s_axil_awready),
      .in_data  ({s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00}),
      .out_valid(aw_valid),
      .out_ready(write_fire),
      .out_data (aw_addr)
  );

  ets_regs_skid #(
      .WIDTH(WORD_W + STRB_W)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_wvalid),
      .in_ready (s_axil_wready),
      .in_data  ({s_axil_wstrb, s_axil_wdata}),
      .out_valid(w_valid),
      .out_ready(write_fire),
      .out_data ({w_strb, w_data})
  );

  ets_regs_skid #(
      .WIDTH(AXIL_ADDR_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_arvalid),
      .in_ready (s_axil_arready),
      .in_data  ({s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00}),
      .out_valid(ar_valid),
      .out_ready(read_fire),
      .out_data (ar_addr)
  );

  // Window decode
  logic                      write_in_window;
  logic                      read_in_window;
  logic [WINDOW_INDEX_W-1:0] write_window;
  logic [WINDOW_INDEX_W-1:0] read_window;
  logic [   NUM_WINDOWS-1:0] window_write_hit;
  logic [   NUM_WINDOWS-1:0] window_read_hit;
  logic [   NUM_WINDOWS-1:0] window_irq;
  logic [        WORD_W-1:0] window_read_data    [NUM_WINDOWS];
  logic                      window_write_ok;
  logic                      window_read_ok;
  logic                      window_read_pending;
  logic [WINDOW_INDEX_W-1:0] window_read_index;
  logic                      window_read_hit_q;

  assign write_window    = aw_addr[11:10];
  assign read_window     = ar_addr[11:10];
  assign write_in_window = (aw_addr[15:12] == WINDOW_AREA) && (write_window != 2'd3);
  assign read_in_window  = (ar_addr[15:12] == WINDOW_AREA) && (read_window != 2'd3);

  // Pair an address with its data, one write and one read a cycle. A window
  // read holds off the next read for the cycle its unit needs, so that
  // responses stay in order.
  assign write_fire      = aw_valid && w_valid && (!s_axil_bvalid || s_axil_bready);
  assign read_fire       = ar_valid && !window_read_pending && (!s_axil_rvalid || s_axil_rready);

  // Register state
  logic             [    WORD_W-1:0] scratch;
  logic             [     IRQ_W-1:0] irq_raw;
  logic             [     IRQ_W-1:0] irq_enable;
  logic             [ NUM_PORTS-1:0] down_events;
  logic             [ NUM_PORTS-1:0] sched_events;
  logic             [ NUM_PORTS-1:0] lock_events;
  logic             [ NUM_PORTS-1:0] alarm_events;
  logic             [    INCR_W-1:0] incr_shadow;
  logic             [    INCR_W-1:0] incr_live;
  ets_offset_t                       step_shadow;
  logic             [      NS_W-1:0] pps_width;
  logic                              step_busy;
  ets_key_t                          capture_snap;
  ets_key_t                          pps_snap;
  ets_sync_cfg_t                     sync_shadow;
  ets_sync_cfg_t                     sync_live;
  logic             [          31:0] alarm_hold;
  ets_trig_cfg_t                     trig_shadow;
  ets_trig_cfg_t                     trig_live;
  ets_ring_cfg_t                     ring_shadow        [NUM_RINGS];
  ets_ring_cfg_t                     ring_live          [NUM_RINGS];
  logic             [RING_PTR_W-1:0] ring_tail          [NUM_RINGS];
  ets_port_cfg_t                     port_shadow        [NUM_PORTS];
  ets_port_cfg_t                     port_live          [NUM_PORTS];
  ets_sched_admin_t                  sched_shadow       [NUM_PORTS];
  ets_sched_admin_t                  sched_live         [NUM_PORTS];
  logic             [ GCL_IDX_W-1:0] gcl_index          [NUM_PORTS];
  logic             [    GATE_W-1:0] gcl_gates          [NUM_PORTS];
  logic             [INTERVAL_W-1:0] gcl_interval       [NUM_PORTS];

  // Command pulses
  logic                              step_pulse;
  logic                              capture_pulse;
  logic             [ NUM_PORTS-1:0] alarm_clear_pulse;
  logic                              trig_arm_pulse;
  logic                              trig_force_pulse;
  logic             [ NUM_RINGS-1:0] ring_restart_pulse;
  logic             [ NUM_PORTS-1:0] sched_commit_pulse;
  logic                              gcl_write_pulse;
  logic             [    PORT_W-1:0] gcl_port_q;
  logic             [ GCL_IDX_W-1:0] gcl_index_q;
  logic             [    GATE_W-1:0] gcl_gates_q;
  logic             [INTERVAL_W-1:0] gcl_interval_q;

  // Event edges
  logic                              trig_fired_q;
  logic             [ NUM_PORTS-1:0] locked_q;
  logic             [ NUM_PORTS-1:0] port_was_up;
  logic             [ NUM_PORTS-1:0] port_down_event;
  logic             [ NUM_PORTS-1:0] alarm_q;
  logic             [     IRQ_W-1:0] irq_events;

  // Look up the current word at an address. The write path uses the same
  // view so that byte strobes merge into what a read would return.
  function automatic logic [WORD_W:0] lookup(input logic [AXIL_ADDR_W-1:0] addr);
    logic [WORD_W-1:0] word;
    logic hit;
    logic [PORT_W-1:0] port;
    logic ring;
    word = '0;
    hit  = 1'b1;
    port = addr[9:7];
    ring = addr[6];
    unique case (addr[15:10])
      REGION_GLOBAL: begin
        if (addr[9:6] inside {RING_REGION, RING_REGION + 4'd1}) begin
          unique case (addr[5:0])
            OFF_RING_CTRL: begin
              word[0]    = ring_shadow[ring].enable;
              word[12:8] = ring_shadow[ring].size_log2;
            end
            OFF_RING_BASE_LO: word = ring_shadow[ring].base[31:0];
            OFF_RING_BASE_HI: word = ring_shadow[ring].base[63:32];
            OFF_RING_COALESCE:
            word = {ring_shadow[ring].flush_timeout, ring_shadow[ring].coalesce_count};
            OFF_RING_TIMER: word = ring_shadow[ring].coalesce_timer;
            OFF_RING_TAIL: word = ring_tail[ring];
            OFF_RING_CMD: word = '0;
            OFF_RING_HEAD: word = cfg.ring_status[ring].head;
            OFF_RING_STATUS: begin
              word[3:0] = cfg.ring_status[ring].status;
              word[4]   = cfg.ring_status[ring].stopped;
            end
            default: hit = 1'b0;
          endcase
        end else begin
          unique case (addr[9:0])
            OFF_ID:             word = BLOCK_ID;
            OFF_VERSION:        word = BLOCK_VERSION;
            OFF_SCRATCH:        word = scratch;
            OFF_FEATURES:       word = BLOCK_FEATURES;
            OFF_IRQ_RAW:        word[IRQ_W-1:0] = irq_raw;
            OFF_IRQ_STATUS:     word[IRQ_W-1:0] = irq_raw & irq_enable;
            OFF_IRQ_ENABLE:     word[IRQ_W-1:0] = irq_enable;
            OFF_PORT_EVENTS:    word = {alarm_events, lock_events, sched_events, down_events};
            OFF_TB_INCR_LO:     word = incr_shadow[31:0];
            OFF_TB_INCR_HI:     word[7:0] = incr_shadow[INCR_W-1:32];
            OFF_TB_STEP_FRAC:   word[FRAC_W-1:0] = step_shadow.magnitude.frac;
            OFF_TB_STEP_NS: begin
              word[NS_W-1:0] = step_shadow.magnitude.ns;
              word[31]       = step_shadow.negative;
            end
            OFF_TB_STEP_SEC_LO: word = step_shadow.magnitude.sec[31:0];
            OFF_TB_STEP_SEC_HI: word[15:0] = step_shadow.magnitude.sec[SEC_W-1:32];
            OFF_TB_PPS_WIDTH:   word[NS_W-1:0] = pps_width;
            OFF_TB_CMD:         word = '0;
            OFF_TB_STATUS: begin
              word[3:0] = cfg.tb_step_status;
              word[4]   = step_busy;
            end
            OFF_TB_CAPT_FRAC:   word[FRAC_W-1:0] = cfg.tb_captured.ts.frac;
            OFF_TB_CAPT_NS:     word[NS_W-1:0] = capture_snap.ts.ns;
            OFF_TB_CAPT_SEC_LO: word = capture_snap.ts.sec[31:0];
            OFF_TB_CAPT_SEC_HI: begin
              word[15:0]  = capture_snap.ts.sec[SEC_W-1:32];
              word[31:28] = capture_snap.epoch;
            end
            OFF_TB_PPS_FRAC:    word[FRAC_W-1:0] = cfg.tb_pps_in.ts.frac;
            OFF_TB_PPS_NS:      word[NS_W-1:0] = pps_snap.ts.ns;
            OFF_TB_PPS_SEC_LO:  word = pps_snap.ts.sec[31:0];
            OFF_TB_PPS_SEC_HI: begin
              word[15:0]  = pps_snap.ts.sec[SEC_W-1:32];
              word[31:28] = pps_snap.epoch;
            end
            OFF_SYNC_GAINS: begin
              word[4:0]   = sync_shadow.kp_shift;
              word[12:8]  = sync_shadow.ki_shift;
              word[23:16] = sync_shadow.lock_count;
            end
            OFF_SYNC_JAM:       word = sync_shadow.jam_threshold;
            OFF_SYNC_LOCK:      word = sync_shadow.lock_threshold;
            OFF_SYNC_CAL:       word[15:0] = sync_shadow.calibration;
            OFF_SYNC_CMD:       word = '0;
            OFF_ALARM_HOLD:     word = alarm_hold;
            OFF_ALARM_CLEAR:    word = '0;
            OFF_ALARM_STATE:    word[NUM_PORTS-1:0] = cfg.alarm_state;
            OFF_TRIG_CTRL: begin
              word[0]    = trig_shadow.triggered_mode;
              word[1]    = trig_shadow.rearm;
              word[15:8] = trig_shadow.kinds;
            end
            OFF_TRIG_COUNT:     word = {trig_shadow.post_count, trig_shadow.pre_count};
            OFF_TRIG_CMD:       word = '0;
            OFF_TRIG_STATUS:    word[1:0] = {cfg.trig_fired, cfg.trig_armed};
            default:            hit = 1'b0;
          endcase
        end
      end
      REGION_PORT: begin
        unique case (addr[6:0])
          OFF_PORT_CTRL: begin
            word[0]   = port_shadow[port].enable;
            word[1]   = port_shadow[port].key_mode;
            word[6:4] = port_shadow[port].default_pcp;
          end
          OFF_PORT_BYTE_TIME: word[BYTE_TIME_W-1:0] = port_shadow[port].byte_time;
          OFF_PORT_PHY_LATENCY: word[LATENCY_W-1:0] = port_shadow[port].phy_latency;
          OFF_PORT_SNAP: word[SNAP_W-1:0] = port_shadow[port].snap_len;
          OFF_PORT_JABBER: word[LEN_W-1:0] = port_shadow[port].jabber_limit;
          OFF_PORT_PCP_CLASS: word[NUM_CLASSES*CLASS_W-1:0] = port_shadow[port].pcp_class;
          OFF_PORT_TICK: word[TICK_W-1:0] = port_shadow[port].tick_interval;
          OFF_PORT_DOWN_TIMEOUT: word = port_shadow[port].down_timeout;
          OFF_PORT_RX_INCR_LO: word = port_shadow[port].rx_incr[31:0];
          OFF_PORT_RX_INCR_HI: word[7:0] = port_shadow[port].rx_incr[INCR_W-1:32];
          OFF_PORT_GUARD_01: word = port_shadow[port].guard[31:0];
          OFF_PORT_GUARD_23: word = port_shadow[port].guard[63:32];
          OFF_PORT_GUARD_45: word = port_shadow[port].guard[95:64];
          OFF_PORT_GUARD_67: word = port_shadow[port].guard[127:96];
          OFF_PORT_CMD: word = '0;
          OFF_PORT_STATUS: begin
            word[1:0] = cfg.port_state[port];
            word[4]   = cfg.port_locked[port];
          end
          default: hit = 1'b0;
        endcase
      end
      REGION_SCHED: begin
        unique case (addr[6:0])
          OFF_SCHED_BASE_FRAC: word[FRAC_W-1:0] = sched_shadow[port].base.frac;
          OFF_SCHED_BASE_NS: word[NS_W-1:0] = sched_shadow[port].base.ns;
          OFF_SCHED_BASE_SEC_LO: word = sched_shadow[port].base.sec[31:0];
          OFF_SCHED_BASE_SEC_HI: word[15:0] = sched_shadow[port].base.sec[SEC_W-1:32];
          OFF_SCHED_NUMERATOR: word = sched_shadow[port].numerator;
          OFF_SCHED_DENOMINATOR: word = sched_shadow[port].denominator;
          OFF_SCHED_CHANGE_FRAC: word[FRAC_W-1:0] = sched_shadow[port].change.frac;
          OFF_SCHED_CHANGE_NS: word[NS_W-1:0] = sched_shadow[port].change.ns;
          OFF_SCHED_CHANGE_SEC_LO: word = sched_shadow[port].change.sec[31:0];
          OFF_SCHED_CHANGE_SEC_HI: word[15:0] = sched_shadow[port].change.sec[SEC_W-1:32];
          OFF_SCHED_LENGTH: word[GCL_LEN_W-1:0] = sched_shadow[port].length;
          OFF_SCHED_CMD: word = '0;
          OFF_SCHED_STATUS: begin
            word[3:0] = cfg.sched_status[port].status;
            word[4]   = cfg.sched_status[port].busy;
            word[5]   = cfg.sched_status[port].pending;
            word[6]   = cfg.sched_status[port].switched;
            word[7]   = cfg.sched_status[port].oper_valid;
            word[8]   = cfg.sched_status[port].oper_bank;
          end
          OFF_SCHED_OPER_CYCLE: word[CYCLE_W-1:0] = cfg.sched_status[port].oper_cycle;
          OFF_GCL_ENTRY: word[15:0] = {gcl_gates[port], gcl_index[port]};
          OFF_GCL_INTERVAL: word = gcl_interval[port];
          default: hit = 1'b0;
        endcase
      end
      default: hit = 1'b0;
    endcase
    return {hit, word};
  endfunction

  // Decode both channels
  logic [WORD_W-1:0] write_mask;
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] write_bits;
  logic              write_hit;
  logic [WORD_W-1:0] write_old;
  logic [WORD_W-1:0] read_word;
  logic              read_hit;
  logic [PORT_W-1:0] write_port;
  logic              write_ring;
  logic [       9:0] write_offset;
  logic              write_global;
  logic              write_ring_area;
  logic              write_port_area;
  logic              write_sched_area;

  always_comb begin
    for (int i = 0; i < STRB_W; i++) begin
      write_mask[i*8+:8] = {8{w_strb[i]}};
    end
    {write_hit, write_old} = lookup(aw_addr);
    {read_hit, read_word}  = lookup(ar_addr);
  end

  assign write_word       = (write_old & ~write_mask) | (w_data & write_mask);
  assign write_bits       = w_data & write_mask;
  assign write_port       = aw_addr[9:7];
  assign write_ring       = aw_addr[6];
  assign write_offset     = aw_addr[9:0];
  assign write_global     = write_fire && (aw_addr[15:10] == REGION_GLOBAL);
  assign write_ring_area  = write_global && (aw_addr[9:6] inside {RING_REGION, RING_REGION + 4'd1});
  assign write_port_area  = write_fire && (aw_addr[15:10] == REGION_PORT);
  assign write_sched_area = write_fire && (aw_addr[15:10] == REGION_SCHED);

  // Answer writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else if (write_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= (write_in_window ? window_write_ok : write_hit) ? RESP_OKAY : RESP_SLVERR;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // Answer reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RESP_OKAY;
      s_axil_rdata  <= '0;
    end else if (window_read_pending) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= window_read_hit_q ? RESP_OKAY : RESP_SLVERR;
      s_axil_rdata  <= window_read_hit_q ? window_read_data[window_read_index] : '0;
    end else if (read_fire && !read_in_window) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= read_hit ? RESP_OKAY : RESP_SLVERR;
      s_axil_rdata  <= read_word;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  // Wait one cycle for the unit's read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_read_pending <= 1'b0;
      window_read_index   <= '0;
      window_read_hit_q   <= 1'b0;
    end else begin
      window_read_pending <= read_fire && read_in_window;
      if (read_fire && read_in_window) begin
        window_read_index <= read_window;
        window_read_hit_q <= window_read_ok;
      end
    end
  end

  // Select the addressed window's hits
  always_comb begin
    window_write_ok = 1'b0;
    window_read_ok  = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (write_window == WINDOW_INDEX_W'(w)) begin
        window_write_ok = window_write_hit[w];
      end
      if (read_window == WINDOW_INDEX_W'(w)) begin
        window_read_ok = window_read_hit[w];
      end
    end
  end

  // Forward accesses to the windows
  assign stream_win.write = write_fire && write_in_window && (write_window == WINDOW_STREAM)
                            && stream_win.write_hit;
  assign stream_win.write_addr = aw_addr[9:0];
  assign stream_win.write_data = w_data;
  assign stream_win.write_strb = w_strb;
  assign stream_win.read = read_fire && read_in_window && (read_window == WINDOW_STREAM)
                           && stream_win.read_hit;
  assign stream_win.read_addr = ar_addr[9:0];

  assign xtap_win.write = write_fire && write_in_window && (write_window == WINDOW_XTAP)
                          && xtap_win.write_hit;
  assign xtap_win.write_addr = aw_addr[9:0];
  assign xtap_win.write_data = w_data;
  assign xtap_win.write_strb = w_strb;
  assign xtap_win.read = read_fire && read_in_window && (read_window == WINDOW_XTAP)
                         && xtap_win.read_hit;
  assign xtap_win.read_addr = ar_addr[9:0];

  assign stats_win.write = write_fire && write_in_window && (write_window == WINDOW_STATS)
                           && stats_win.write_hit;
  assign stats_win.write_addr = aw_addr[9:0];
  assign stats_win.write_data = w_data;
  assign stats_win.write_strb = w_strb;
  assign stats_win.read = read_fire && read_in_window && (read_window == WINDOW_STATS)
                          && stats_win.read_hit;
  assign stats_win.read_addr = ar_addr[9:0];

  // Collect the windows' answers
  assign window_write_hit = {stats_win.write_hit, xtap_win.write_hit, stream_win.write_hit};
  assign window_read_hit = {stats_win.read_hit, xtap_win.read_hit, stream_win.read_hit};
  assign window_irq = {stats_win.irq_event, xtap_win.irq_event, stream_win.irq_event};
  assign window_read_data[WINDOW_STREAM] = stream_win.read_data;
  assign window_read_data[WINDOW_XTAP] = xtap_win.read_data;
  assign window_read_data[WINDOW_STATS] = stats_win.read_data;

  // Latch multi-word times when their lowest word is read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_snap <= '0;
      pps_snap     <= '0;
    end else if (read_fire && (ar_addr[15:10] == REGION_GLOBAL)) begin
      if (ar_addr[9:0] == OFF_TB_CAPT_FRAC) begin
        capture_snap <= cfg.tb_captured;
      end
      if (ar_addr[9:0] == OFF_TB_PPS_FRAC) begin
        pps_snap <= cfg.tb_pps_in;
      end
    end
  end

  // Global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scratch     <= '0;
      irq_enable  <= '0;
      incr_shadow <= CORE_INCR_NOMINAL;
      incr_live   <= CORE_INCR_NOMINAL;
      step_shadow <= '0;
      pps_width   <= PPS_WIDTH_RESET;
      sync_shadow <= SYNC_RESET;
      sync_live   <= SYNC_RESET;
      alarm_hold  <= ALARM_HOLD_RESET;
      trig_shadow <= '0;
      trig_live   <= '0;
    end else if (write_global && !write_ring_area) begin
      unique case (write_offset)
        OFF_SCRATCH:        scratch <= write_word;
        OFF_IRQ_ENABLE:     irq_enable <= write_word[IRQ_W-1:0];
        OFF_TB_INCR_LO:     incr_shadow[31:0] <= write_word;
        OFF_TB_INCR_HI:     incr_shadow[INCR_W-1:32] <= write_word[7:0];
        OFF_TB_STEP_FRAC:   step_shadow.magnitude.frac <= write_word[FRAC_W-1:0];
        OFF_TB_STEP_NS: begin
          step_shadow.magnitude.ns <= write_word[NS_W-1:0];
          step_shadow.negative     <= write_word[31];
        end
        OFF_TB_STEP_SEC_LO: step_shadow.magnitude.sec[31:0] <= write_word;
        OFF_TB_STEP_SEC_HI: step_shadow.magnitude.sec[SEC_W-1:32] <= write_word[15:0];
        OFF_TB_PPS_WIDTH:   pps_width <= write_word[NS_W-1:0];
        OFF_TB_CMD: begin
          if (write_bits[0]) begin
            incr_live <= incr_shadow;
          end
        end
        OFF_SYNC_GAINS: begin
          sync_shadow.kp_shift   <= write_word[4:0];
          sync_shadow.ki_shift   <= write_word[12:8];
          sync_shadow.lock_count <= write_word[23:16];
        end
        OFF_SYNC_JAM:       sync_shadow.jam_threshold <= write_word;
        OFF_SYNC_LOCK:      sync_shadow.lock_threshold <= write_word;
        OFF_SYNC_CAL:       sync_shadow.calibration <= write_word[15:0];
        OFF_SYNC_CMD: begin
          if (write_bits[0]) begin
            sync_live <= sync_shadow;
          end
        end
        OFF_ALARM_HOLD:     alarm_hold <= write_word;
        OFF_TRIG_CTRL: begin
          trig_shadow.triggered_mode <= write_word[0];
          trig_shadow.rearm          <= write_word[1];
          trig_shadow.kinds          <= write_word[15:8];
        end
        OFF_TRIG_COUNT: begin
          trig_shadow.pre_count  <= write_word[15:0];
          trig_shadow.post_count <= write_word[31:16];
        end
        OFF_TRIG_CMD: begin
          if (write_bits[0]) begin
            trig_live <= trig_shadow;
          end
        end
        default:            ;
      endcase
    end
  end

  // Global command pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_pulse        <= 1'b0;
      capture_pulse     <= 1'b0;
      alarm_clear_pulse <= '0;
      trig_arm_pulse    <= 1'b0;
      trig_force_pulse  <= 1'b0;
    end else begin
      step_pulse <= write_global && (write_offset == OFF_TB_CMD) && write_bits[1];
      capture_pulse <= write_global && (write_offset == OFF_TB_CMD) && write_bits[2];
      alarm_clear_pulse <= (write_global && (write_offset == OFF_ALARM_CLEAR))
                           ? write_bits[NUM_PORTS-1:0] : '0;
      trig_arm_pulse <= write_global && (write_offset == OFF_TRIG_CMD) && write_bits[1];
      trig_force_pulse <= write_global && (write_offset == OFF_TRIG_CMD) && write_bits[2];
    end
  end

  // Track a step until the time base reports it done. A new request in
  // the same cycle as the done keeps busy set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_busy <= 1'b0;
    end else if (write_global && (write_offset == OFF_TB_CMD) && write_bits[1]) begin
      step_busy <= 1'b1;
    end else if (cfg.tb_step_done) begin
      step_busy <= 1'b0;
    end
  end

  // Ring registers
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic ring_write;
    assign ring_write = write_ring_area && (write_ring == 1'(r));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_shadow[r]        <= RING_RESET;
        ring_live[r]          <= RING_RESET;
        ring_tail[r]          <= '0;
        ring_restart_pulse[r] <= 1'b0;
      end else begin
        ring_restart_pulse[r] <= ring_write && (aw_addr[5:0] == OFF_RING_CMD) && write_bits[1];
        if (ring_write) begin
          unique case (aw_addr[5:0])
            OFF_RING_CTRL: begin
              ring_shadow[r].enable    <= write_word[0];
              ring_shadow[r].size_log2 <= write_word[12:8];
            end
            OFF_RING_BASE_LO: ring_shadow[r].base[31:0] <= write_word;
            OFF_RING_BASE_HI: ring_shadow[r].base[63:32] <= write_word;
            OFF_RING_COALESCE: begin
              ring_shadow[r].coalesce_count <= write_word[15:0];
              ring_shadow[r].flush_timeout  <= write_word[31:16];
            end
            OFF_RING_TIMER: ring_shadow[r].coalesce_timer <= write_word;
            OFF_RING_TAIL: ring_tail[r] <= write_word;
            OFF_RING_CMD: begin
              if (write_bits[0]) begin
                ring_live[r] <= ring_shadow[r];
              end
            end
            default: ;
          endcase
        end
      end
    end

    always_comb begin
      cfg.ring[r]      = ring_live[r];
      cfg.ring[r].tail = ring_tail[r];
    end
  end

  // Port and schedule registers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic port_write;
    logic sched_write;
    assign port_write  = write_port_area && (write_port == PORT_W'(p));
    assign sched_write = write_sched_area && (write_port == PORT_W'(p));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_shadow[p] <= PORT_RESET;
        port_live[p]   <= PORT_RESET;
      end else if (port_write) begin
        unique case (aw_addr[6:0])
          OFF_PORT_CTRL: begin
            port_shadow[p].enable      <= write_word[0];
            port_shadow[p].key_mode    <= ets_key_mode_e'(write_word[1]);
            port_shadow[p].default_pcp <= write_word[6:4];
          end
          OFF_PORT_BYTE_TIME: port_shadow[p].byte_time <= write_word[BYTE_TIME_W-1:0];
          OFF_PORT_PHY_LATENCY: port_shadow[p].phy_latency <= write_word[LATENCY_W-1:0];
          OFF_PORT_SNAP: port_shadow[p].snap_len <= write_word[SNAP_W-1:0];
          OFF_PORT_JABBER: port_shadow[p].jabber_limit <= write_word[LEN_W-1:0];
          OFF_PORT_PCP_CLASS: port_shadow[p].pcp_class <= write_word[NUM_CLASSES*CLASS_W-1:0];
          OFF_PORT_TICK: port_shadow[p].tick_interval <= write_word[TICK_W-1:0];
          OFF_PORT_DOWN_TIMEOUT: port_shadow[p].down_timeout <= write_word;
          OFF_PORT_RX_INCR_LO: port_shadow[p].rx_incr[31:0] <= write_word;
          OFF_PORT_RX_INCR_HI: port_shadow[p].rx_incr[INCR_W-1:32] <= write_word[7:0];
          OFF_PORT_GUARD_01: port_shadow[p].guard[31:0] <= write_word;
          OFF_PORT_GUARD_23: port_shadow[p].guard[63:32] <= write_word;
          OFF_PORT_GUARD_45: port_shadow[p].guard[95:64] <= write_word;
          OFF_PORT_GUARD_67: port_shadow[p].guard[127:96] <= write_word;
          OFF_PORT_CMD: begin
            if (write_bits[0]) begin
              port_live[p] <= port_shadow[p];
            end
          end
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sched_shadow[p]       <= '0;
        sched_live[p]         <= '0;
        sched_commit_pulse[p] <= 1'b0;
        gcl_index[p]          <= '0;
        gcl_gates[p]          <= '0;
        gcl_interval[p]       <= '0;
      end else begin
        sched_commit_pulse[p] <= sched_write && (aw_addr[6:0] == OFF_SCHED_CMD) && write_bits[0];
        if (sched_write) begin
          unique case (aw_addr[6:0])
            OFF_SCHED_BASE_FRAC: sched_shadow[p].base.frac <= write_word[FRAC_W-1:0];
            OFF_SCHED_BASE_NS: sched_shadow[p].base.ns <= write_word[NS_W-1:0];
            OFF_SCHED_BASE_SEC_LO: sched_shadow[p].base.sec[31:0] <= write_word;
            OFF_SCHED_BASE_SEC_HI: sched_shadow[p].base.sec[SEC_W-1:32] <= write_word[15:0];
            OFF_SCHED_NUMERATOR: sched_shadow[p].numerator <= write_word;
            OFF_SCHED_DENOMINATOR: sched_shadow[p].denominator <= write_word;
            OFF_SCHED_CHANGE_FRAC: sched_shadow[p].change.frac <= write_word[FRAC_W-1:0];
            OFF_SCHED_CHANGE_NS: sched_shadow[p].change.ns <= write_word[NS_W-1:0];
            OFF_SCHED_CHANGE_SEC_LO: sched_shadow[p].change.sec[31:0] <= write_word;
            OFF_SCHED_CHANGE_SEC_HI:
            sched_shadow[p].change.sec[SEC_W-1:32] <= write_word[15:0];
            OFF_SCHED_LENGTH: sched_shadow[p].length <= write_word[GCL_LEN_W-1:0];
            OFF_SCHED_CMD: begin
              if (write_bits[0]) begin
                sched_live[p] <= sched_shadow[p];
              end
            end
            OFF_GCL_ENTRY: begin
              gcl_index[p] <= write_word[7:0];
              gcl_gates[p] <= write_word[15:8];
            end
            OFF_GCL_INTERVAL: begin
              gcl_interval[p] <= write_word;
              gcl_index[p]    <= gcl_index[p] + 1'b1;
            end
            default: ;
          endcase
        end
      end
    end

    assign cfg.port[p]  = port_live[p];
    assign cfg.sched[p] = sched_live[p];
  end

  // Send admin list entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gcl_write_pulse <= 1'b0;
      gcl_port_q      <= '0;
      gcl_index_q     <= '0;
      gcl_gates_q     <= '0;
      gcl_interval_q  <= '0;
    end else begin
      gcl_write_pulse <= write_sched_area && (aw_addr[6:0] == OFF_GCL_INTERVAL);
      if (write_sched_area && (aw_addr[6:0] == OFF_GCL_INTERVAL)) begin
        gcl_port_q     <= write_port;
        gcl_index_q    <= gcl_index[write_port];
        gcl_gates_q    <= gcl_gates[write_port];
        gcl_interval_q <= write_word;
      end
    end
  end

  // Collect interrupt events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_fired_q <= 1'b0;
      locked_q     <= '0;
      alarm_q      <= '0;
      port_was_up  <= '0;
    end else begin
      trig_fired_q <= cfg.trig_fired;
      locked_q     <= cfg.port_locked;
      alarm_q      <= cfg.alarm_state;
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_was_up[port] <= cfg.port_state[port] != PORT_DOWN;
      end
    end
  end

  // Flag ports that went down
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_down_event[port] = port_was_up[port] && (cfg.port_state[port] == PORT_DOWN);
    end
  end

  always_comb begin
    irq_events                    = '0;
    irq_events[IRQ_CAPTURE]       = cfg.ring_event[RING_CAPTURE];
    irq_events[IRQ_VIOLATION]     = cfg.ring_event[RING_VIOLATION];
    irq_events[IRQ_CAPTURE_ERR]   = cfg.ring_error_event[RING_CAPTURE];
    irq_events[IRQ_VIOLATION_ERR] = cfg.ring_error_event[RING_VIOLATION];
    irq_events[IRQ_TRIGGER]       = cfg.trig_fired && !trig_fired_q;
    irq_events[IRQ_SCHED]         = |cfg.sched_event;
    irq_events[IRQ_STEP]          = cfg.tb_step_done;
    irq_events[IRQ_PPS_IN]        = cfg.tb_pps_in_event;
    irq_events[IRQ_PORT_DOWN]     = |port_down_event;
    irq_events[IRQ_LOCK]          = |(cfg.port_locked ^ locked_q);
    irq_events[IRQ_ALARM]         = |(cfg.alarm_state & ~alarm_q);
    irq_events[IRQ_STREAM]        = window_irq[WINDOW_STREAM];
    irq_events[IRQ_XTAP]          = window_irq[WINDOW_XTAP];
    irq_events[IRQ_STATS]         = window_irq[WINDOW_STATS];
  end

  // Sticky status, an event wins over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_raw      <= '0;
      down_events  <= '0;
      sched_events <= '0;
      lock_events  <= '0;
      alarm_events <= '0;
      irq          <= 1'b0;
    end else begin
      irq_raw <= irq_events | (irq_raw & ~((write_global && (write_offset == OFF_IRQ_STATUS))
                                            ? write_bits[IRQ_W-1:0] : '0));
      if (write_global && (write_offset == OFF_PORT_EVENTS)) begin
        down_events  <= port_down_event | (down_events & ~write_bits[7:0]);
        sched_events <= cfg.sched_event | (sched_events & ~write_bits[15:8]);
        lock_events  <= (cfg.port_locked ^ locked_q) | (lock_events & ~write_bits[23:16]);
        alarm_events <= (cfg.alarm_state & ~alarm_q) | (alarm_events & ~write_bits[31:24]);
      end else begin
        down_events  <= port_down_event | down_events;
        sched_events <= cfg.sched_event | sched_events;
        lock_events  <= (cfg.port_locked ^ locked_q) | lock_events;
        alarm_events <= (cfg.alarm_state & ~alarm_q) | alarm_events;
      end
      irq <= |(irq_raw & irq_enable);
    end
  end

  // Drive the units
  assign cfg.tb_incr        = incr_live;
  assign cfg.tb_step        = step_pulse;
  assign cfg.tb_step_offset = step_shadow;
  assign cfg.tb_capture     = capture_pulse;
  assign cfg.tb_pps_width   = pps_width;
  assign cfg.sync           = sync_live;
  assign cfg.alarm_hold     = alarm_hold;
  assign cfg.alarm_clear    = alarm_clear_pulse;
  assign cfg.gcl_write      = gcl_write_pulse;
  assign cfg.gcl_port       = gcl_port_q;
  assign cfg.gcl_index      = gcl_index_q;
  assign cfg.gcl_gates      = gcl_gates_q;
  assign cfg.gcl_interval   = gcl_interval_q;
  assign cfg.sched_commit   = sched_commit_pulse;
  assign cfg.trig           = trig_live;
  assign cfg.trig_arm       = trig_arm_pulse;
  assign cfg.trig_force     = trig_force_pulse;
  assign cfg.ring_restart   = ring_restart_pulse;

endmodule
