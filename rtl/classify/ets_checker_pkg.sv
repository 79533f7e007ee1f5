// Checker internal types

package ets_checker_pkg;
  import ets_pkg::*;

  localparam int unsigned CTX_DEPTH = 4;
  localparam int unsigned CTX_IDX_W = 2;
  localparam int unsigned TAG_W = 8;

  // Stream lookups in a row that the stream table allows
  localparam int unsigned LOOKUP_RUN = 32;

  // A key item waiting for its stream lookup, with the context of its
  // frame and its tags and PTP flag. last is set for the final key item,
  // and lookup is clear for a final key that repeats the provisional one.
  typedef struct packed {
    logic [REC_SLOT_W-1:0] slot;
    logic [CTX_IDX_W-1:0]  index;
    ets_stream_key_t       key;
    logic                  last;
    logic                  lookup;
    logic [1:0]            tags;
    logic                  ptp;
  } ets_pending_key_t;

  // Cycles from an end-descriptor grant to the verdict stage
  localparam int unsigned END_LATENCY = 4;

  // Cycles from a take to its phase query. The first-bit path and the
  // last-bit path use the same distance, so their queries and lookups
  // never meet in one cycle.
  localparam int unsigned QUERY_AFTER_TAKE = 11;

  // Start-token fields kept for the header, and whether the stream key
  // comes in a later key item
  typedef struct packed {
    logic                  key_late;
    logic [REC_SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0]    epoch;
    ets_time_t             ts;
    logic                  unlocked;
    logic [CLASS_W-1:0]    tclass;
    logic [PCP_W-1:0]      pcp;
    logic [VID_W-1:0]      vid;
    logic [1:0]            tags;
    logic                  ptp;
  } ets_ctx_start_t;

  // Verdict limits on the duration D of a frame, in 1/256 ns, saturated
  // to LIMIT_MIN and LIMIT_MAX. LIMIT_MIN lies below every limit of a
  // frame that matters, and no duration reaches LIMIT_MAX.
  localparam int unsigned LIMIT_W = 32;
  localparam logic signed [LIMIT_W-1:0] LIMIT_MAX = {1'b0, {(LIMIT_W - 1) {1'b1}}};
  localparam logic signed [LIMIT_W-1:0] LIMIT_MIN = -(LIMIT_W'(1) << 25);

  // Schedule facts and the limits at the switch, found beside the phase
  // query: D > crossing runs past the switch, D > past misses the new window
  typedef struct packed {
    logic                      unscheduled;
    logic signed [LIMIT_W-1:0] crossing;
    logic signed [LIMIT_W-1:0] past;
  } ets_ctx_sched_t;

  // First bit of a frame, kept for a commit accepted after its view was
  // sampled; pending tells that the first-bit path already found the
  // frame pending a switch
  typedef struct packed {
    ets_key_t           key;
    logic [GUARD_W-1:0] guard;
    logic [CLASS_W-1:0] tclass;
    logic               pending;
  } ets_ctx_first_t;

  // Phase of the first bit, and the bank it was taken in
  typedef struct packed {
    logic              bank;
    logic [QUOT_W-1:0] quotient;
    logic [REM_W-1:0]  remainder;
  } ets_ctx_phase_t;

  // Gate window at the first bit, the guard band used, and the limit
  // D > plain that misses the window close
  typedef struct packed {
    logic [GCL_IDX_W-1:0]      entry;
    logic                      gate;
    ets_window_kind_e          kind;
    logic [WINDOW_W-1:0]       open;
    logic [WINDOW_W-1:0]       close;
    logic [GUARD_W-1:0]        guard;
    logic signed [LIMIT_W-1:0] plain;
  } ets_ctx_window_t;

  // Stream lookup and window verdict, before the schedule is known to
  // apply; bin is the statistics histogram bin
  typedef struct packed {
    logic                   hit;
    logic [STREAM_ID_W-1:0] id;
    logic                   early;
    logic                   late;
    logic [4:0]             bin;
  } ets_ctx_stream_t;

  // One frame between its start token and its end descriptor, with the
  // cycle time of its bank for the lookup of a late key
  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    ets_ctx_stream_t stream;
    ets_ctx_start_t start;
    ets_ctx_sched_t sched;
    ets_ctx_phase_t phase;
    ets_ctx_window_t window;
  } ets_ctx_t;

endpackage
