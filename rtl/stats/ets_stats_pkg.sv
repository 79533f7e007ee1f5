// Statistics definitions

package ets_stats_pkg;
  import ets_pkg::*;

  // Counter and bin widths
  localparam int unsigned COUNT_W = 64;
  localparam int unsigned BIN_W = 32;
  localparam int unsigned INC_W = 32;
  localparam int unsigned NUM_BINS = 32;
  localparam int unsigned BIN_IDX_W = 5;
  localparam int unsigned BINS_PER_ROW = 8;
  localparam int unsigned BIN_GROUPS = NUM_BINS / BINS_PER_ROW;
  localparam int unsigned GROUP_W = 2;

  // Table codes of STATS_SELECT.TABLE
  localparam int unsigned TABLE_PORT = 0;
  localparam int unsigned TABLE_CLASS = 1;
  localparam int unsigned TABLE_STREAM = 2;
  localparam int unsigned TABLE_HIST = 3;
  localparam int unsigned TABLE_W = 2;

  // Port counters
  localparam int unsigned PORT_FRAMES = 0;
  localparam int unsigned PORT_BYTES = 1;
  localparam int unsigned PORT_ERR_CRC = 2;
  localparam int unsigned PORT_ERR_RUNT = 3;
  localparam int unsigned PORT_ERR_JABBER = 4;
  localparam int unsigned PORT_ERR_CODE = 5;
  localparam int unsigned PORT_ERR_NO_SFD = 6;
  localparam int unsigned PORT_DROP_SFD = 7;
  localparam int unsigned PORT_DROP_QUEUE = 8;
  localparam int unsigned PORT_DROP_TRIGGER = 9;
  localparam int unsigned PORT_DROP_CAPTURE_FULL = 10;
  localparam int unsigned PORT_DROP_VIOLATION = 11;
  localparam int unsigned PORT_DROP_STOPPED = 12;
  localparam int unsigned PORT_DROP_RESET = 13;
  localparam int unsigned PORT_VIOL_GATE = 14;
  localparam int unsigned PORT_VIOL_GUARD = 15;
  localparam int unsigned PORT_VIOL_EARLY = 16;
  localparam int unsigned PORT_VIOL_LATE = 17;
  localparam int unsigned PORT_VIOL_XTAP_LATENCY = 18;
  localparam int unsigned PORT_VIOL_XTAP_TIMEOUT = 19;
  localparam int unsigned PORT_VIOL_FRAME_ERROR = 20;
  localparam int unsigned PORT_XTAP_UNTRACKED = 21;
  localparam int unsigned PORT_FIELDS = 22;

  // Class counters
  localparam int unsigned CLASS_FRAMES = 0;
  localparam int unsigned CLASS_BYTES = 1;
  localparam int unsigned CLASS_GATE = 2;
  localparam int unsigned CLASS_GUARD = 3;
  localparam int unsigned CLASS_FIELDS = 4;
  localparam int unsigned CLASS_ROWS = NUM_PORTS * NUM_CLASSES;

  // Stream counters
  localparam int unsigned STREAM_FRAMES = 0;
  localparam int unsigned STREAM_BYTES = 1;
  localparam int unsigned STREAM_IN_WINDOW = 2;
  localparam int unsigned STREAM_EARLY = 3;
  localparam int unsigned STREAM_LATE = 4;
  localparam int unsigned STREAM_FIELDS = 5;

  // Events counted where they happen, and the port counter each feeds
  localparam int unsigned EV_TRIGGER = STATS_EV_TRIGGER;
  localparam int unsigned EV_CAPTURE_FULL = STATS_EV_CAPTURE_FULL;
  localparam int unsigned EV_VIOLATION = STATS_EV_VIOLATION;
  localparam int unsigned EV_STOPPED = STATS_EV_STOPPED;
  localparam int unsigned EV_RESET = STATS_EV_RESET;
  localparam int unsigned EV_XTAP_TIMEOUT = STATS_EV_XTAP_TIMEOUT;
  localparam int unsigned EV_XTAP_UNTRACKED = STATS_EVENTS;
  localparam int unsigned NUM_EVENTS = STATS_EVENTS + 1;
  localparam int unsigned EVENT_W = STATS_EVENT_W;

  // Most records a ring writer can lose for one port in one cycle
  localparam int unsigned RING_LOST_MAX = 97;

  function automatic int unsigned event_field(input int unsigned ev);
    case (ev)
      EV_TRIGGER:      return PORT_DROP_TRIGGER;
      EV_CAPTURE_FULL: return PORT_DROP_CAPTURE_FULL;
      EV_VIOLATION:    return PORT_DROP_VIOLATION;
      EV_STOPPED:      return PORT_DROP_STOPPED;
      EV_RESET:        return PORT_DROP_RESET;
      EV_XTAP_TIMEOUT: return PORT_VIOL_XTAP_TIMEOUT;
      default:         return PORT_XTAP_UNTRACKED;
    endcase
  endfunction

  // Frame update as it waits in the queue
  typedef struct packed {
    logic                   epoch;
    logic [PORT_W-1:0]      port;
    logic [CLASS_W-1:0]     tclass;
    logic [LEN_W-1:0]       length;
    ets_rx_errors_t         errors;
    ets_kinds_t             kinds;
    logic [DROP_W-1:0]      drops;
    logic [DROP_W-1:0]      drops_queue;
    logic                   stream;
    logic [STREAM_ID_W-1:0] stream_id;
    logic [BIN_IDX_W-1:0]   bin;
  } ets_stats_frame_t;

endpackage
