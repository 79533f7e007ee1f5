// Cross-tap matcher reference model

#ifndef ETS_MODEL_XTAP_H
#define ETS_MODEL_XTAP_H

#include <stdint.h>

#include "ets_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ETS_XTAP_PAIRS 4u
#define ETS_XTAP_HISTORY 65536u

typedef struct {
  int enable;
  unsigned source;
  unsigned sink;
  uint32_t min_ns;
  uint32_t max_ns;
  uint32_t timeout_ns;
} ets_xtap_pair;

typedef enum { ETS_XTAP_PENDING = 0, ETS_XTAP_MATCHED = 1, ETS_XTAP_EXPIRED = 2 } ets_xtap_state;

// One source frame of a pair and what became of it
typedef struct {
  ets_u128 at;
  uint32_t signature;
  uint32_t sig_length;
  ets_xtap_state state;
  int reported;
  ets_u128 matched_at;
} ets_xtap_entry;

typedef struct {
  ets_xtap_pair pair;
  ets_xtap_entry entries[ETS_XTAP_HISTORY];
  unsigned count;
  unsigned oldest_pending;
  unsigned overflow;
} ets_xtap_lane;

typedef struct {
  ets_xtap_lane lanes[ETS_XTAP_PAIRS];
  unsigned matched;
  unsigned late;
  unsigned early;
  unsigned expired;
  unsigned false_timeouts;
} ets_xtap_model;

// Verdict of one frame on the sink side of any pair
typedef struct {
  uint32_t kinds;
  int matched;
  uint32_t latency_ns;
  int timed_out_early;
} ets_xtap_result;

void ets_xtap_reset(ets_xtap_model *model);
void ets_xtap_set_pair(ets_xtap_model *model, unsigned index, const ets_xtap_pair *pair);
void ets_xtap_frame(ets_xtap_model *model, unsigned port, ets_u128 at, uint32_t signature, uint32_t sig_length,
                    ets_xtap_result *result);

// A timeout record seen from the design: 0 expected, 1 not known yet,
// -1 its source frame was matched within the timeout, -2 reported twice
int ets_xtap_timeout_seen(ets_xtap_model *model, unsigned port, ets_u128 at);

// Expire everything still pending; returns the timeouts not yet reported
unsigned ets_xtap_finish(ets_xtap_model *model);

#ifdef __cplusplus
}
#endif

#endif
