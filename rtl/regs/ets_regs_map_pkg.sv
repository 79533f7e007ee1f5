// Register block address map and reset values

package ets_regs_map_pkg;
  import ets_pkg::*;

  // Bus word and responses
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
  localparam logic [9:0] OFF_TRIG_STEPS_LOST = 10'h290;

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

  // PORT_EVENTS fields, one bit per port from each field's low bit, at the
  // same place in every build size
  localparam int unsigned EVENTS_DOWN_LSB = 0;
  localparam int unsigned EVENTS_SCHED_LSB = 8;
  localparam int unsigned EVENTS_LOCK_LSB = 16;
  localparam int unsigned EVENTS_ALARM_LSB = 24;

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

endpackage
