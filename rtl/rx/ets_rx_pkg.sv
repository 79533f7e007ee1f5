// Receive path records

package ets_rx_pkg;
  import ets_pkg::*;

  localparam int unsigned LANES = XGMII_W / 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned WORD_IDX_W = LEN_W - LANE_W + 1;
  localparam int unsigned SNAP_WORDS_W = $clog2(SNAP_MAX / LANES) + 1;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned DELTA_W = BYTE_TIME_W + 5;

  // Control characters
  localparam logic [7:0] CHAR_START = 8'hFB;
  localparam logic [7:0] CHAR_TERMINATE = 8'hFD;
  localparam logic [7:0] CHAR_IDLE = 8'h07;
  localparam logic [7:0] SFD_BYTE = 8'hD5;

  // Shortest frame that is not a runt, and the magic FCS residue
  localparam int unsigned MIN_FRAME = 64;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  // One decoded rx word
  typedef struct packed {
    logic               valid;
    logic [XGMII_W-1:0] data;
    logic [COUNT_W-1:0] lo;
    logic [COUNT_W-1:0] hi;
    logic               sfd;
    logic [LANE_W-1:0]  stamp_lane;
    logic               no_sfd;
    logic [COUNT_W-1:0] cancel_before;
    logic [COUNT_W-1:0] cancel_after;
    logic               close;
    logic               close_first;
    logic               code;
    logic               jabber;
    logic [LEN_W-1:0]   length;
  } ets_rx_word_t;

  // What the front end decided for one frame at its SFD
  typedef struct packed {
    logic                           accept;
    logic [EPOCH_W-1:0]             epoch;
    ets_time_t                      ts;
    logic                           unlocked;
    logic                           no_sfd;
    logic [DROP_W-1:0]              drops;
    logic                           drops_extra;
    logic [SNAP_W-1:0]              snap;
    logic [NUM_CLASSES*CLASS_W-1:0] pcp_class;
    logic [PCP_W-1:0]               default_pcp;
    ets_key_mode_e                  key_mode;
  } ets_rx_ctx_t;

  // One realigned entry: frame start, a word and frame end, in that order
  typedef struct packed {
    logic               valid;
    logic               sof;
    ets_rx_ctx_t        ctx;
    logic               word;
    logic [XGMII_W-1:0] data;
    logic [COUNT_W-1:0] bytes;
    logic               eof;
    logic [LEN_W-1:0]   length;
    logic               code;
    logic               jabber;
  } ets_rx_entry_t;

  // Parse results carried by a start token
  typedef struct packed {
    logic [CLASS_W-1:0] tclass;
    logic [PCP_W-1:0]   pcp;
    logic [VID_W-1:0]   vid;
    logic [1:0]         tags;
    logic               ptp;
    ets_stream_key_t    key;
  } ets_parse_result_t;

endpackage
