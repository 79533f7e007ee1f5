// Elmshorn-TSN shared definitions

package ets_pkg;

  // Block size
`ifdef ETS_REDUCED
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned PORT_W = 1;
  // Pad the record's port field to its full-size width
  localparam int unsigned PORT_PAD_W = 2;
`else
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned PORT_W = 3;
`endif
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned CLASS_W = 3;

  // Time format
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 30;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned TIME_W = SEC_W + NS_W + FRAC_W;
  localparam int unsigned KEY_W = EPOCH_W + TIME_W;
  localparam int unsigned NS_PER_SEC = 1_000_000_000;

  // Elapsed time since a base, in 1/256 ns
  localparam int unsigned ELAPSED_W = 72;
  localparam int unsigned ELAPSED_FRAC_W = 8;

  // Counter increments and durations
  localparam int unsigned INCR_INT_W = 8;
  localparam int unsigned INCR_FRAC_W = 32;
  localparam int unsigned INCR_W = INCR_INT_W + INCR_FRAC_W;
  localparam logic [INCR_W-1:0] CORE_INCR_NOMINAL = 40'h01_E04C_D918;
  localparam logic [INCR_W-1:0] RX_INCR_NOMINAL = 40'h06_6666_6666;
  localparam int unsigned BYTE_TIME_W = 24;
  localparam logic [BYTE_TIME_W-1:0] BYTE_TIME_10G = 24'h00_CCCD;
  localparam logic [BYTE_TIME_W-1:0] BYTE_TIME_1G = 24'h08_0000;
  localparam int unsigned LATENCY_W = 24;
  localparam int unsigned GUARD_W = 16;

  // Frames
  localparam int unsigned LEN_W = 14;
  localparam int unsigned SNAP_W = 9;
  localparam int unsigned SNAP_MIN = 64;
  localparam int unsigned SNAP_MAX = 256;
  localparam int unsigned DROP_W = 32;
  localparam int unsigned SIG_W = 32;
  localparam int unsigned VID_W = 12;
  localparam int unsigned PCP_W = 3;
  localparam int unsigned TICK_W = 16;
  localparam int unsigned XGMII_W = 64;
  localparam int unsigned XGMII_CTRL_W = 8;

  // Stream key
  localparam int unsigned MAC_W = 48;
  localparam int unsigned IP_ADDR_W = 128;
  localparam int unsigned KEY_DATA_W = 2 * IP_ADDR_W + 8 + 16 + 16;
  localparam int unsigned STREAM_ID_W = 12;
`ifdef ETS_REDUCED
  localparam int unsigned NUM_STREAMS = 256;
`else
  localparam int unsigned NUM_STREAMS = 4096;
`endif

  // Statistics events counted where they happen
  localparam int unsigned STATS_EVENTS = 6;
  localparam int unsigned STATS_EVENT_W = 8;
  localparam int unsigned STATS_EV_TRIGGER = 0;
  localparam int unsigned STATS_EV_CAPTURE_FULL = 1;
  localparam int unsigned STATS_EV_VIOLATION = 2;
  localparam int unsigned STATS_EV_STOPPED = 3;
  localparam int unsigned STATS_EV_RESET = 4;
  localparam int unsigned STATS_EV_XTAP_TIMEOUT = 5;

  // Schedules
  localparam int unsigned GCL_DEPTH = 256;
  localparam int unsigned GCL_IDX_W = 8;
  localparam int unsigned GCL_LEN_W = 9;
  localparam int unsigned GATE_W = 8;
  localparam int unsigned INTERVAL_W = 32;
  localparam int unsigned CYCLE_W = 30;
  localparam int unsigned CYCLE_MAX = (1 << CYCLE_W) - 1;
  localparam int unsigned RATIO_W = 32;
  localparam int unsigned RECIP_W = 65;
  localparam int unsigned QUOT_W = 64;
  localparam int unsigned REM_W = CYCLE_W + ELAPSED_FRAC_W;
  localparam int unsigned WINDOW_W = 32;
  localparam int unsigned NUM_BANKS = 2;

  // Records
  localparam int unsigned LINE_W = 512;
  localparam int unsigned LINE_BYTES = LINE_W / 8;
  localparam int unsigned UNIT_BYTES = 32;
  localparam int unsigned UNITS_W = 4;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned REC_BUF_LINES = 512;
  localparam int unsigned REC_BUF_ADDR_W = 9;
  localparam int unsigned REC_QUEUE_DEPTH = 256;
  localparam int unsigned REC_SLOT_W = 8;
  localparam int unsigned DATA_FIFO_DEPTH = 64;
  localparam int unsigned START_FIFO_DEPTH = 8;
  localparam int unsigned END_FIFO_DEPTH = 16;

  // Shortest lead of a change time over the master time while its commit
  // runs: above the longest guard band plus the furthest an unjammed slave
  // can run ahead, so that no frame decided before T_switch is known can
  // reach it
  localparam int unsigned CHANGE_LEAD_NS = 140_000;

  // Drain counts: losses at the SFD per rx word, and frames accepted
  // without a start token, at most one per rx word of the parser's depth
  localparam int unsigned SFD_LOST_W = 5;
  localparam int unsigned DRAIN_CUT_W = 4;

  // AXI
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_ID_W = 4;
  localparam logic [AXI_ID_W-1:0] AXI_ID = '0;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam int unsigned VIOL_MAX_SLOTS = 4;
  localparam int unsigned RING_LOG2_W = 5;
  localparam int unsigned RING_PTR_W = 32;

  // Rings
  localparam int unsigned RING_CAPTURE = 0;
  localparam int unsigned RING_VIOLATION = 1;
  localparam int unsigned NUM_RINGS = 2;

  // Timestamp
  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } ets_time_t;

  // Order key, compared by epoch first
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    ets_time_t          ts;
  } ets_key_t;

  // Signed offset for a step
  typedef struct packed {
    logic      negative;
    ets_time_t magnitude;
  } ets_offset_t;

  // Stream key
  typedef enum logic [1:0] {
    KEY_NONE = 2'd0,
    KEY_L2   = 2'd1,
    KEY_IPV4 = 2'd2,
    KEY_IPV6 = 2'd3
  } ets_key_kind_e;

  typedef enum logic {
    MODE_L2 = 1'b0,
    MODE_IP = 1'b1
  } ets_key_mode_e;

  // L2 data is {dmac, vid, pcp} in the low bits; IP data is
  // {src, dst, protocol, source port, destination port}, IPv4
  // addresses zero-extended
  typedef struct packed {
    ets_key_kind_e         kind;
    logic [PORT_W-1:0]     port;
    logic [KEY_DATA_W-1:0] data;
  } ets_stream_key_t;

  // Receive error flags
  typedef struct packed {
    logic [2:0] reserved;
    logic       no_sfd;
    logic       code;
    logic       jabber;
    logic       runt;
    logic       crc;
  } ets_rx_errors_t;

  // Start FIFO entry: start token, watermark tick or late stream key.
  // A start token with key_late set is followed by key items (is_key set):
  // provisional ones with key_late set, then one final one with key_late
  // clear, whose key_same tells that it repeats the last provisional key.
  typedef struct packed {
    logic               is_tick;
    logic               is_key;
    logic               key_late;
    logic               key_same;
    logic [EPOCH_W-1:0] epoch;
    ets_time_t          ts;
    logic               unlocked;
    logic [CLASS_W-1:0] tclass;
    logic [PCP_W-1:0]   pcp;
    logic [VID_W-1:0]   vid;
    logic [1:0]         tags;
    logic               ptp;
    ets_stream_key_t    key;
  } ets_start_t;

  // End FIFO entry
  typedef struct packed {
    logic [LEN_W-1:0]  length;
    logic [SNAP_W-1:0] captured;
    ets_rx_errors_t    errors;
    logic [DROP_W-1:0] drops;
    logic [SIG_W-1:0]  signature;
    logic [LEN_W-1:0]  sig_length;
  } ets_end_t;

  // Record types
  typedef enum logic [7:0] {
    REC_CAPTURE   = 8'h01,
    REC_VIOLATION = 8'h02,
    REC_STEP      = 8'h03,
    REC_PAD       = 8'h04
  } ets_rec_type_e;

  // Violation kinds
  typedef struct packed {
    logic reserved;
    logic frame_error;
    logic xtap_timeout;
    logic xtap_latency;
    logic stream_late;
    logic stream_early;
    logic guard;
    logic gate_closed;
  } ets_kinds_t;

  typedef enum logic [1:0] {
    WIN_OPEN        = 2'd0,
    WIN_CLOSED      = 2'd1,
    WIN_ALWAYS_OPEN = 2'd2,
    WIN_NONE        = 2'd3
  } ets_window_kind_e;

  // First word of every record
  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    ets_rx_errors_t       errors;
    logic                 violation;
    logic                 truncated;
    logic                 discontinuity;
    logic                 unlocked;
    logic [EPOCH_W-1:0]   epoch;
    logic                 step_lost;
`ifdef ETS_REDUCED
    logic [PORT_PAD_W-1:0] port_pad;
`endif
    logic [PORT_W-1:0]    port;
    logic [UNITS_W-1:0]   units;
    ets_rec_type_e        rec_type;
  } ets_rec_word0_t;

  // Capture header, 32 bytes, word 0 in the lowest bits
  typedef struct packed {
    logic [STREAM_ID_W-1:0] stream_id;
    ets_kinds_t             kinds;
    logic [VID_W-1:0]       vid;
    logic [DROP_W-1:0]      drops;
    logic [1:0]             tags;
    logic                   ptp;
    logic [PCP_W-1:0]       pcp;
    logic [CLASS_W-1:0]     tclass;
    logic [SNAP_W-1:0]      captured;
    logic [LEN_W-1:0]       length;
    logic                   stream_hit;
    logic                   unscheduled;
    logic [NS_W-1:0]        ns;
    logic [FRAC_W-1:0]      frac;
    logic [SEC_W-1:0]       sec;
    ets_rec_word0_t         word0;
  } ets_capture_hdr_t;

  // Cross-tap latency verdict of one end descriptor
  typedef struct packed {
    logic                kind;
    logic [WINDOW_W-1:0] latency;
  } ets_xtap_result_t;

  // Last-bit close in the violation details, in whole ns, saturated
  localparam int unsigned LAST_CLOSE_W = 22;

  // Violation details, the upper half of a violation record
  typedef struct packed {
    logic [WINDOW_W-1:0]     xtap_latency;
    logic [GUARD_W-1:0]      guard;
    logic [GCL_IDX_W-1:0]    last_entry;
    logic [GCL_IDX_W-1:0]    entry;
    logic [WINDOW_W-1:0]     window_close;
    logic [WINDOW_W-1:0]     window_open;
    logic [LAST_CLOSE_W-1:0] last_close;
    ets_window_kind_e        last_window_kind;
    ets_window_kind_e        window_kind;
    logic [REM_W-1:0]        remainder;
    logic [QUOT_W-1:0]       cycle;
  } ets_violation_detail_t;

  // Header line written by the checker: capture header and the
  // violation details in one 64-byte line
  typedef struct packed {
    ets_violation_detail_t detail;
    ets_capture_hdr_t      capture;
  } ets_header_line_t;

  // Step record, 32 bytes
  typedef struct packed {
    logic [SEC_W-1:0]   offset_sec;
    logic [FRAC_W-1:0]  offset_frac;
    logic [2:0]         reserved;
    logic               offset_negative;
    logic [NS_W-1:0]    offset_ns;
    logic [NS_W-1:0]    master_ns;
    logic [SEC_W-1:0]   master_sec;
    logic [FRAC_W-1:0]  master_frac;
    ets_rec_word0_t     word0;
  } ets_step_rec_t;

  // Status codes
  typedef enum logic [3:0] {
    ST_OK           = 4'd0,
    ST_BUSY         = 4'd1,
    ST_ZERO_DENOM   = 4'd2,
    ST_NOT_WHOLE_NS = 4'd3,
    ST_CYCLE_RANGE  = 4'd4,
    ST_LENGTH_RANGE = 4'd5,
    ST_CHANGE_PAST  = 4'd6,
    ST_PENDING      = 4'd7,
    ST_TABLE_FULL   = 4'd8,
    ST_DUPLICATE    = 4'd9,
    ST_NOT_FOUND    = 4'd10,
    ST_SLVERR       = 4'd11,
    ST_DECERR       = 4'd12,
    ST_CHANGE_NEAR  = 4'd13
  } ets_status_e;

  // Port activation
  typedef enum logic [1:0] {
    PORT_DOWN       = 2'd0,
    PORT_ACTIVATING = 2'd1,
    PORT_UP         = 2'd2,
    PORT_DRAINING   = 2'd3
  } ets_port_state_e;

  // Receive configuration, carried into the rx domain
  typedef struct packed {
    logic                          enable;
    ets_key_t                      accept_from;
    logic [BYTE_TIME_W-1:0]        byte_time;
    logic [LATENCY_W-1:0]          phy_latency;
    logic [SNAP_W-1:0]             snap_len;
    logic [LEN_W-1:0]              jabber_limit;
    logic [NUM_CLASSES*CLASS_W-1:0] pcp_class;
    logic [PCP_W-1:0]              default_pcp;
    ets_key_mode_e                 key_mode;
    logic [TICK_W-1:0]             tick_interval;
  } ets_rx_cfg_t;

  // Port configuration in the core
  typedef struct packed {
    logic                            enable;
    logic [BYTE_TIME_W-1:0]          byte_time;
    logic [LATENCY_W-1:0]            phy_latency;
    logic [SNAP_W-1:0]               snap_len;
    logic [LEN_W-1:0]                jabber_limit;
    logic [NUM_CLASSES*CLASS_W-1:0]  pcp_class;
    logic [PCP_W-1:0]                default_pcp;
    ets_key_mode_e                   key_mode;
    logic [TICK_W-1:0]               tick_interval;
    logic [31:0]                     down_timeout;
    logic [NUM_CLASSES*GUARD_W-1:0]  guard;
    logic [INCR_W-1:0]               rx_incr;
  } ets_port_cfg_t;

  // Synchronizer loop settings, shared by every port
  typedef struct packed {
    logic [4:0]  kp_shift;
    logic [4:0]  ki_shift;
    logic [31:0] jam_threshold;
    logic [31:0] lock_threshold;
    logic [7:0]  lock_count;
    logic [15:0] calibration;
  } ets_sync_cfg_t;

  // Schedule admin values of one port
  typedef struct packed {
    ets_time_t            base;
    logic [RATIO_W-1:0]   numerator;
    logic [RATIO_W-1:0]   denominator;
    ets_time_t            change;
    logic [GCL_LEN_W-1:0] length;
  } ets_sched_admin_t;

  typedef struct packed {
    ets_status_e status;
    logic        busy;
    logic        pending;
    logic        switched;
    logic        oper_valid;
    logic        oper_bank;
    logic [CYCLE_W-1:0] oper_cycle;
  } ets_sched_status_t;

  // Schedule view of one port, as the classifier needs it
  typedef struct packed {
    logic               oper_valid;
    logic               oper_bank;
    ets_time_t          oper_base;
    logic [CYCLE_W-1:0] oper_cycle;
    logic               next_valid;
    ets_time_t          next_base;
    logic [CYCLE_W-1:0] next_cycle;
    ets_key_t           t_switch;
    logic               switched;
    logic               hold;
    ets_key_t           hold_from;
  } ets_sched_view_t;

  // Trigger
  typedef struct packed {
    logic              triggered_mode;
    logic              rearm;
    ets_kinds_t        kinds;
    logic [15:0]       pre_count;
    logic [15:0]       post_count;
  } ets_trig_cfg_t;

  typedef struct packed {
    logic enable;
    logic [AXI_ADDR_W-1:0] base;
    logic [RING_LOG2_W-1:0] size_log2;
    logic [RING_PTR_W-1:0] tail;
    logic [15:0] coalesce_count;
    logic [31:0] coalesce_timer;
    logic [15:0] flush_timeout;
  } ets_ring_cfg_t;

  typedef struct packed {
    logic stopped;
    ets_status_e status;
    logic [RING_PTR_W-1:0] head;
  } ets_ring_status_t;

  // Interrupt causes
  typedef enum int unsigned {
    IRQ_CAPTURE       = 0,
    IRQ_VIOLATION     = 1,
    IRQ_CAPTURE_ERR   = 2,
    IRQ_VIOLATION_ERR = 3,
    IRQ_TRIGGER       = 4,
    IRQ_SCHED         = 5,
    IRQ_STEP          = 6,
    IRQ_PPS_IN        = 7,
    IRQ_PORT_DOWN     = 8,
    IRQ_LOCK          = 9,
    IRQ_ALARM         = 10,
    IRQ_STREAM        = 11,
    IRQ_XTAP          = 12,
    IRQ_STATS         = 13
  } ets_irq_e;
  localparam int unsigned IRQ_W = 14;

  // Key order: epochs wrap, and at most two are live, so the later
  // epoch is the one a small step ahead of the other
  function automatic logic key_less(input ets_key_t a, input ets_key_t b);
    logic [EPOCH_W-1:0] ahead;
    ahead = b.epoch - a.epoch;
    if (a.epoch != b.epoch) return ahead < (1 << (EPOCH_W - 1));
    return a.ts < b.ts;
  endfunction

endpackage
