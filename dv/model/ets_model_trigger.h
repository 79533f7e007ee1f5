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
} ets_trig_entry;

// The ring always has room, and every record is decided as it is written.
// A read side that trails the writes must give the same outcome, because each
// capture record's treatment is fixed by the write order. Clearing
// triggered_mode while the read side trails is not modelled
typedef struct {
  ets_trig_state state;
  int rearm;
  uint32_t kinds;
  uint32_t pre;
  uint32_t post;
  uint32_t post_left;
  uint32_t fired;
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

#ifdef __cplusplus
}
#endif

#endif
