// Checker internal types

package ets_checker_pkg;
  import ets_pkg::*;

  localparam int unsigned CTX_DEPTH = 4;
  localparam int unsigned CTX_IDX_W = 2;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned DURATION_W = 32;
  localparam int unsigned DELTA_W = 40;
  localparam int unsigned SPAN_W = 42;

  // Start-token fields kept for the header
  typedef struct packed {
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

  // Schedule facts found by the elapsed stage
  typedef struct packed {
    logic               unscheduled;
    logic               bank;
    logic               pending;
    logic [DELTA_W-1:0] delta;
  } ets_ctx_sched_t;

  // Phase of the first bit
  typedef struct packed {
    logic [QUOT_W-1:0] quotient;
    logic [REM_W-1:0]  remainder;
  } ets_ctx_phase_t;

  // Gate window at the first bit
  typedef struct packed {
    logic [GCL_IDX_W-1:0] entry;
    logic                 gate;
    ets_window_kind_e     kind;
    logic [WINDOW_W-1:0]  open;
    logic [WINDOW_W-1:0]  close;
  } ets_ctx_window_t;

  // Window of the new schedule at the switch, for frames before it,
  // with its close in 1/256 ns after the switch
  typedef struct packed {
    ets_window_kind_e kind;
    logic [REM_W:0]   close;
  } ets_ctx_switch_t;

  // One frame between its start token and its end descriptor
  typedef struct packed {
    ets_ctx_start_t  start;
    ets_ctx_sched_t  sched;
    ets_ctx_phase_t  phase;
    ets_ctx_window_t window;
    ets_ctx_switch_t switch_window;
  } ets_ctx_t;

endpackage
