// Cross-tap matcher reference model

#include "ets_model_xtap.h"

#include <string.h>

#include "ets_model_stream.h"

#ifdef __cplusplus
extern "C" {
#endif

#define UNITS_PER_NS ((ets_u128)1 << ETS_FRAC_BITS)

void ets_xtap_reset(ets_xtap_model *model) { memset(model, 0, sizeof(*model)); }

void ets_xtap_set_pair(ets_xtap_model *model, unsigned index, const ets_xtap_pair *pair) {
  ets_xtap_lane *lane = &model->lanes[index % ETS_XTAP_PAIRS];
  lane->pair = *pair;
  lane->count = 0;
  lane->oldest_pending = 0;
  lane->overflow = 0;
}

// Expire the entries of a lane whose timeout the sink's time has passed
static void expire(ets_xtap_model *model, ets_xtap_lane *lane, ets_u128 now, int everything) {
  ets_u128 timeout = (ets_u128)lane->pair.timeout_ns * UNITS_PER_NS;
  for (unsigned i = lane->oldest_pending; i < lane->count; i++) {
    ets_xtap_entry *entry = &lane->entries[i];
    if (entry->state != ETS_XTAP_PENDING) continue;
    if (!everything && entry->at + timeout >= now) break;
    entry->state = ETS_XTAP_EXPIRED;
    model->expired++;
  }
  while (lane->oldest_pending < lane->count && lane->entries[lane->oldest_pending].state != ETS_XTAP_PENDING)
    lane->oldest_pending++;
}

void ets_xtap_frame(ets_xtap_model *model, unsigned port, ets_u128 at, uint32_t signature, uint32_t sig_length,
                    ets_xtap_result *result) {
  memset(result, 0, sizeof(*result));

  // Match as the sink of a pair: the oldest pending entry with the same signature and length
  for (unsigned p = 0; p < ETS_XTAP_PAIRS; p++) {
    ets_xtap_lane *lane = &model->lanes[p];
    if (!lane->pair.enable || lane->pair.sink != port) continue;
    expire(model, lane, at, 0);
    for (unsigned i = lane->oldest_pending; i < lane->count; i++) {
      ets_xtap_entry *entry = &lane->entries[i];
      if (entry->state != ETS_XTAP_PENDING || entry->signature != signature || entry->sig_length != sig_length)
        continue;
      if (entry->at > at) break;
      entry->state = ETS_XTAP_MATCHED;
      entry->matched_at = at;
      ets_u128 latency = at - entry->at;
      result->matched = 1;
      result->latency_ns = (uint32_t)(latency >> ETS_FRAC_BITS);
      if (entry->reported) {
        result->timed_out_early = 1;
        model->false_timeouts++;
      }
      if (latency < (ets_u128)lane->pair.min_ns * UNITS_PER_NS) {
        result->kinds |= ETS_KIND_XTAP_LATENCY;
        model->early++;
      } else if (latency > (ets_u128)lane->pair.max_ns * UNITS_PER_NS) {
        result->kinds |= ETS_KIND_XTAP_LATENCY;
        model->late++;
      }
      model->matched++;
      break;
    }
    while (lane->oldest_pending < lane->count && lane->entries[lane->oldest_pending].state != ETS_XTAP_PENDING)
      lane->oldest_pending++;
  }

  // Enter the frame as the source of a pair
  for (unsigned p = 0; p < ETS_XTAP_PAIRS; p++) {
    ets_xtap_lane *lane = &model->lanes[p];
    if (!lane->pair.enable || lane->pair.source != port) continue;
    if (lane->count >= ETS_XTAP_HISTORY) {
      lane->overflow++;
      continue;
    }
    ets_xtap_entry *entry = &lane->entries[lane->count++];
    memset(entry, 0, sizeof(*entry));
    entry->at = at;
    entry->signature = signature;
    entry->sig_length = sig_length;
  }
}

int ets_xtap_timeout_seen(ets_xtap_model *model, unsigned port, ets_u128 at) {
  for (unsigned p = 0; p < ETS_XTAP_PAIRS; p++) {
    ets_xtap_lane *lane = &model->lanes[p];
    if (!lane->pair.enable || (lane->pair.source != port && lane->pair.sink != port)) continue;
    for (unsigned i = 0; i < lane->count; i++) {
      ets_xtap_entry *entry = &lane->entries[i];
      if (entry->at != at) continue;
      if (entry->reported) return -2;
      entry->reported = 1;
      if (entry->state == ETS_XTAP_MATCHED) {
        model->false_timeouts++;
        return -1;
      }
      return 0;
    }
  }
  return 1;
}

unsigned ets_xtap_finish(ets_xtap_model *model) {
  unsigned missing = 0;
  for (unsigned p = 0; p < ETS_XTAP_PAIRS; p++) {
    ets_xtap_lane *lane = &model->lanes[p];
    if (!lane->pair.enable) continue;
    expire(model, lane, 0, 1);
    for (unsigned i = 0; i < lane->count; i++)
      missing += lane->entries[i].state == ETS_XTAP_EXPIRED && !lane->entries[i].reported;
  }
  return missing;
}

// Testbench calls

static ets_xtap_model xtap_model;

void ets_dpi_xtap_clear(void) { ets_xtap_reset(&xtap_model); }

void ets_dpi_xtap_pair(int index, int enable, int source, int sink, unsigned min_ns, unsigned max_ns,
                       unsigned timeout_ns) {
  ets_xtap_pair pair = {enable != 0, (unsigned)source & 7u, (unsigned)sink & 7u, min_ns, max_ns, timeout_ns};
  ets_xtap_set_pair(&xtap_model, (unsigned)index, &pair);
}

// Cross-tap verdict of the frame in hand, in ring order
void ets_dpi_xtap_check(int port, unsigned long long sec, unsigned ns, unsigned frac, unsigned *kinds,
                        int *matched, unsigned *latency_ns, int *timed_out_early) {
  uint32_t length;
  const uint8_t *bytes = ets_dpi_frame_data(&length);
  ets_frame_info info;
  ets_time sfd = {sec, ns, frac};
  ets_xtap_result result;
  ets_frame_parse(bytes, length, (unsigned)port & 7u, 0, 0, &info);
  ets_xtap_frame(&xtap_model, (unsigned)port & 7u, ets_time_to_units(sfd), info.signature, info.sig_length, &result);
  *kinds = result.kinds;
  *matched = result.matched;
  *latency_ns = result.latency_ns;
  *timed_out_early = result.timed_out_early;
}

int ets_dpi_xtap_timeout(int port, unsigned long long sec, unsigned ns, unsigned frac) {
  ets_time at = {sec, ns, frac};
  return ets_xtap_timeout_seen(&xtap_model, (unsigned)port & 7u, ets_time_to_units(at));
}

int ets_dpi_xtap_finish(void) { return (int)ets_xtap_finish(&xtap_model); }

// Counts for the test's report: 0 matched, 1 late, 2 early, 3 expired, 4 false timeouts
int ets_dpi_xtap_count(int which) {
  switch (which) {
    case 0: return (int)xtap_model.matched;
    case 1: return (int)xtap_model.late;
    case 2: return (int)xtap_model.early;
    case 3: return (int)xtap_model.expired;
    case 4: return (int)xtap_model.false_timeouts;
    default: return -1;
  }
}

// Timestamp of the n-th expired source frame no timeout record has named
int ets_dpi_xtap_missing(int index, int *source, unsigned long long *sec, unsigned *ns, unsigned *frac) {
  int seen = 0;
  for (unsigned p = 0; p < ETS_XTAP_PAIRS; p++) {
    ets_xtap_lane *lane = &xtap_model.lanes[p];
    for (unsigned i = 0; i < lane->count; i++) {
      ets_xtap_entry *entry = &lane->entries[i];
      if (entry->state != ETS_XTAP_EXPIRED || entry->reported) continue;
      if (seen++ != index) continue;
      ets_time t = ets_units_to_time(entry->at);
      *source = (int)lane->pair.source;
      *sec = t.sec;
      *ns = t.ns;
      *frac = t.frac;
      return 0;
    }
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
