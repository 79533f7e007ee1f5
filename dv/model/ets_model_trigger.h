// Capture FIFO read side model

#ifndef ETS_MODEL_TRIGGER_H
#define ETS_MODEL_TRIGGER_H

#include <stdint.h>

#include "ets_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ETS_TRIG_FIFO_UNITS 1024u
#define ETS_TRIG_FREE_MIN 54u
#define ETS_TRIG_FIFO_RECORDS 1024u
#define ETS_TRIG_HISTORY 65536u
#define ETS_LEDGERS 4

// Free bytes of a ring at a used position, and a fill with records of one size
uint32_t ets_ring_free_bytes(uint32_t used, uint32_t tail, uint32_t size_log2);
uint32_t ets_ring_fill(uint32_t head, uint32_t tail, uint32_t size_log2, uint32_t record_bytes, uint32_t *count);

typedef enum {
  ETS_TRIG_CONTINUOUS = 0,
  ETS_TRIG_ARMED = 1,
  ETS_TRIG_POST = 2,
  ETS_TRIG_STOPPED = 3
} ets_trig_state;

typedef enum {
  ETS_TRIG_UNKNOWN = -1,
  ETS_TRIG_HELD = 0,
  ETS_TRIG_PASSED = 1,
  ETS_TRIG_DISCARDED = 2
} ets_trig_outcome_e;

typedef struct {
  uint32_t seq;
  unsigned port;
  unsigned units;
  uint32_t kinds;
  int step;
  uint32_t drops;
  int discontinuity;
  int released;
  int marked;
  uint32_t armed_period;
} ets_trig_entry;

// The ring always has room. Each capture record's treatment is fixed by the
// write order: released, marked for discard, or held in the armed period it
// was written in. The read side applies it when it reaches the record. With
// read_hold set the read side stands at its next record to pass, as behind a
// stalled ring writer, so a later change of mode meets the records it has not
// decided on. The free-space rule is applied to the records the model holds
typedef struct {
  ets_trig_state state;
  int rearm;
  uint32_t kinds;
  uint32_t pre;
  uint32_t post;
  uint32_t post_left;
  uint32_t fired;
  uint32_t armed_period;
  int read_hold;
  ets_trig_entry fifo[ETS_TRIG_FIFO_RECORDS];
  unsigned head;
  unsigned count;
  unsigned used_units;
  uint32_t next_seq;
  ets_loss loss;
  int8_t outcome[ETS_TRIG_HISTORY];
  uint32_t drops[ETS_TRIG_HISTORY];
} ets_trig_model;

void ets_trig_reset(ets_trig_model *model);
void ets_trig_config(ets_trig_model *model, int triggered, int rearm, uint32_t kinds, uint32_t pre, uint32_t post);
void ets_trig_arm(ets_trig_model *model);
void ets_trig_force(ets_trig_model *model);
uint32_t ets_trig_record(ets_trig_model *model, unsigned port, unsigned units, uint32_t kinds, int step,
                         uint32_t drops, int discontinuity);
int ets_trig_outcome(const ets_trig_model *model, uint32_t seq, uint32_t *drops);
int ets_trig_armed(const ets_trig_model *model);
void ets_trig_read_hold(ets_trig_model *model, int hold);
unsigned ets_trig_undecided(const ets_trig_model *model);

#ifdef __cplusplus
}
#endif

#endif
