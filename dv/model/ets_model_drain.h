// Crossing drain and reset accounting model

#ifndef ETS_MODEL_DRAIN_H
#define ETS_MODEL_DRAIN_H

#include <stdint.h>

#include "ets_model.h"

#ifdef __cplusplus
extern "C" {
#endif

// Crossing and port queue sizes
#define ETS_DRAIN_START_DEPTH 8u
#define ETS_DRAIN_START_RESERVE 2u
#define ETS_DRAIN_DATA_DEPTH 64u
#define ETS_DRAIN_END_DEPTH 16u
#define ETS_DRAIN_QUEUE_SLOTS 256u
#define ETS_DRAIN_BUFFER_LINES 512u

// Receive edges from the one that samples a frame's closing word to the
// one that writes its end descriptor
#define ETS_DRAIN_END_LATENCY 3
#define ETS_DRAIN_END_LATENCY_SPLIT 4

uint32_t ets_drain_end_latency(uint32_t start_lane, uint32_t close_lane);

// Whether a frame's start token has key_late set, so that a final key item
// follows it. bytes run from the destination address to the end of the FCS,
// and start_lane is the lane of its /S/
int ets_drain_key_late(const uint8_t *bytes, uint32_t length, uint32_t start_lane);

// Outcome at a receive reset whose first edge with the reset low is
// reset_edge: a frame whose SFD word (or cancelling word) was sampled at
// sfd_edge is received only before that edge, and is cut off when its end
// descriptor is written after it. close_edge is -1 while the closing word
// was not sampled
typedef enum { ETS_DRAIN_NOT_RECEIVED = 0, ETS_DRAIN_COMPLETE = 1, ETS_DRAIN_CUT = 2 } ets_drain_outcome;

ets_drain_outcome ets_drain_at_reset(long long sfd_edge, long long close_edge, uint32_t start_lane,
                                     uint32_t close_lane, long long reset_edge);

// Frames a stalled port holds: records in its queue, frames in its crossing,
// and frames dropped at the SFD behind them. At a receive reset the frames in
// the crossing count in DROP_QUEUE, the cut frame in DROP_RESET and the SFD
// drops in DROP_SFD, and the port's next record carries all three. A frame
// is admitted with two free start entries beyond those reserved, and holds
// one entry, or two with a final key item. Provisional key items take an
// entry only while four are free
typedef struct {
  uint32_t snap;
  uint32_t records;
  uint32_t start_used;
  uint32_t data_used;
  uint32_t end_used;
  uint32_t sfd_drops;
  uint32_t queue_drops;
  uint32_t cut;
} ets_drain_stall;

void ets_drain_stall_start(ets_drain_stall *stall, uint32_t snap);
// Returns 2 for a frame that became a record, 1 for one admitted into the
// crossing, 0 for one dropped at the SFD. A frame cut by the reset is
// admitted without an end descriptor. provisional is the number of
// provisional key items the frame writes when it finds room for each
int ets_drain_stall_frame(ets_drain_stall *stall, uint32_t length, int cut, int key_late, uint32_t provisional);
// Frames of one kind that the crossing still takes once the record queue is full
uint32_t ets_drain_stall_fits(const ets_drain_stall *stall, uint32_t length, int key_late);
void ets_drain_stall_cancel(ets_drain_stall *stall);
uint32_t ets_drain_stall_carried(const ets_drain_stall *stall);

// Pieces of frames that the port queue's idle check finds in a crossing and
// flushes. A start token without its end descriptor counts in DROP_RESET,
// an end descriptor without its start token counts in DROP_QUEUE with its
// own drops field, and the port's next record carries both, with the
// discontinuity flag
typedef struct {
  uint32_t reset;
  uint32_t queue;
  uint32_t carried;
  int flagged;
} ets_drain_flush;

void ets_drain_flush_start(ets_drain_flush *flush);
void ets_drain_flush_piece(ets_drain_flush *flush, int start_written, int end_written, uint32_t end_drops);

// Per-port accounting from the core reset on
typedef struct {
  uint64_t received;
  uint64_t records;
  uint64_t drops;
  uint64_t flags;
  uint64_t flags_expected;
  uint64_t flag_wrong;
  uint32_t generation_flagged;
} ets_drain_port;

void ets_drain_clear(ets_drain_port *port);
void ets_drain_frame_received(ets_drain_port *port);
// A capture record of the port. Its frame's generation counts the port's
// receive resets before its SFD, from 1, and the first record of each
// later generation carries the discontinuity flag
void ets_drain_record(ets_drain_port *port, uint32_t drops, int discontinuity, uint32_t generation);
// Frames received less records and drop fields, 0 when the identity holds
long long ets_drain_unaccounted(const ets_drain_port *port);

#ifdef __cplusplus
}
#endif

#endif
