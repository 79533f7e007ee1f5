// Statistics model

#ifndef ETS_MODEL_STATS_H
#define ETS_MODEL_STATS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ETS_STATS_STREAMS_MAX 4096u
#define ETS_STATS_PORT_COUNTERS 22u
#define ETS_STATS_CLASS_COUNTERS 4u
#define ETS_STATS_STREAM_COUNTERS 5u
#define ETS_STATS_BINS 32u

// Table codes
#define ETS_STATS_PORT 0
#define ETS_STATS_CLASS 1
#define ETS_STATS_STREAM 2
#define ETS_STATS_HIST 3

// Port counters
enum {
  ETS_PC_FRAMES = 0,
  ETS_PC_BYTES = 1,
  ETS_PC_ERR_CRC = 2,
  ETS_PC_DROP_SFD = 7,
  ETS_PC_DROP_QUEUE = 8,
  ETS_PC_DROP_TRIGGER = 9,
  ETS_PC_DROP_CAPTURE_FULL = 10,
  ETS_PC_DROP_VIOLATION = 11,
  ETS_PC_DROP_STOPPED = 12,
  ETS_PC_DROP_RESET = 13,
  ETS_PC_VIOL_GATE = 14,
  ETS_PC_VIOL_XTAP_TIMEOUT = 19,
  ETS_PC_XTAP_UNTRACKED = 21
};

typedef enum { ETS_STREAM_NONE = 0, ETS_STREAM_IN = 1, ETS_STREAM_EARLY = 2, ETS_STREAM_LATE = 3 } ets_stream_verdict;

// One classified frame as the statistics unit sees it
typedef struct {
  unsigned port;
  unsigned tclass;
  uint32_t length;
  uint32_t errors;  // word 0 bits 31:24
  uint32_t kinds;   // capture header kinds
  int stream_hit;
  unsigned stream_id;
  int scheduled;
  uint64_t remainder;  // first-bit R in 1/256 ns
  uint32_t cycle_ns;
  uint32_t window_offset_ns;
  uint32_t window_length_ns;
  unsigned bin_shift;
} ets_stats_frame;

typedef struct {
  uint64_t port[8][ETS_STATS_PORT_COUNTERS];
  uint64_t tclass[64][ETS_STATS_CLASS_COUNTERS];
  uint64_t stream[ETS_STATS_STREAMS_MAX][ETS_STATS_STREAM_COUNTERS];
  uint32_t hist[ETS_STATS_STREAMS_MAX][ETS_STATS_BINS];
} ets_stats_tables;

#define ETS_STATS_LOG 65536u

// Updates in the order they were counted, kept so that a snapshot taken
// under load can be rebuilt from any per-port prefix of them
typedef enum { ETS_STATS_UPDATE_FRAME, ETS_STATS_UPDATE_DROP, ETS_STATS_UPDATE_TIMEOUT, ETS_STATS_UPDATE_UNTRACKED } ets_stats_update_kind;

typedef struct {
  ets_stats_update_kind kind;
  unsigned port;
  unsigned counter;
  uint64_t count;
  ets_stats_frame frame;
} ets_stats_update;

typedef struct {
  unsigned streams;
  ets_stats_tables live;
  ets_stats_tables snap;
  ets_stats_tables base;
  uint32_t logged;
  uint32_t port_updates[8];
  ets_stats_update log[ETS_STATS_LOG];
} ets_stats_model;

ets_stream_verdict ets_stats_verdict(uint64_t remainder, uint32_t cycle_ns, uint32_t offset_ns, uint32_t length_ns);
unsigned ets_stats_bin(uint64_t remainder, uint32_t cycle_ns, uint32_t offset_ns, unsigned shift,
                       ets_stream_verdict verdict);

int ets_stats_kinds(uint64_t remainder, uint32_t cycle_ns, uint32_t offset_ns, uint32_t length_ns);
void ets_stats_reset(ets_stats_model *model, unsigned streams);
void ets_stats_count(ets_stats_model *model, const ets_stats_frame *frame);
void ets_stats_drop(ets_stats_model *model, unsigned port, unsigned counter, uint64_t count);
void ets_stats_xtap_timeout(ets_stats_model *model, unsigned port);
void ets_stats_xtap_untracked(ets_stats_model *model, unsigned port, uint64_t count);
void ets_stats_snapshot(ets_stats_model *model);
int ets_stats_snapshot_cut(ets_stats_model *model, const uint32_t frames[8]);
uint32_t ets_stats_frames_logged(const ets_stats_model *model, unsigned port);
uint64_t ets_stats_read(const ets_stats_model *model, unsigned table, unsigned index, unsigned counter);

#ifdef __cplusplus
}
#endif

#endif
