// Master time across rate changes and steps

#include "ets_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CORE_INCR_NOMINAL 0x1E04CD918ULL
#define CORE_PERIOD_UPS 1876172608LL
#define UPS_PER_PS 1000000LL
#define MAX_SEGMENTS 64
#define FINE_SHIFT (ETS_INCR_FRAC_BITS - ETS_FRAC_BITS)

// A segment runs at one increment from its start, with master time base_fine there
typedef struct {
  long long start_ps;
  uint64_t incr;
  ets_s128 base_fine;
} master_segment;

static master_segment segments[MAX_SEGMENTS];
static int segment_count;

static void ensure_started(void) {
  if (segment_count > 0) return;
  segments[0].start_ps = 0;
  segments[0].incr = CORE_INCR_NOMINAL;
  segments[0].base_fine = 0;
  segment_count = 1;
}

// Master time in 2^-32 ns at a time in ps since master zero, never below zero
static ets_s128 master_fine(long long at_ps) {
  ensure_started();
  int index = 0;
  for (int i = 0; i < segment_count; i++)
    if (segments[i].start_ps <= at_ps) index = i;
  const master_segment *segment = &segments[index];
  ets_s128 elapsed = (ets_s128)(at_ps - segment->start_ps) * UPS_PER_PS;
  ets_s128 fine = segment->base_fine + elapsed * (ets_s128)segment->incr / CORE_PERIOD_UPS;
  return fine < 0 ? 0 : fine;
}

static void add_segment(long long start_ps, uint64_t incr, ets_s128 base_fine) {
  ensure_started();
  if (segment_count >= MAX_SEGMENTS) return;
  if (base_fine < 0) base_fine = 0;
  segments[segment_count].start_ps = start_ps;
  segments[segment_count].incr = incr;
  segments[segment_count].base_fine = base_fine;
  segment_count++;
}

static void time_out(ets_s128 fine, unsigned long long *sec, unsigned *ns, unsigned *frac) {
  ets_time t = ets_units_to_time((ets_u128)(fine >> FINE_SHIFT));
  *sec = t.sec;
  *ns = t.ns;
  *frac = t.frac;
}

void ets_dpi_master_reset(void) {
  segment_count = 0;
  ensure_started();
}

// New increment, ns with 32 fraction bits, from a time on
void ets_dpi_master_rate(long long at_ps, unsigned long long incr) {
  ets_s128 base = master_fine(at_ps);
  add_segment(at_ps, incr, base);
}

// Signed step from a time on, at the increment in use
void ets_dpi_master_step(long long at_ps, int negative, unsigned long long sec, unsigned ns, unsigned frac) {
  ets_time magnitude = {sec, ns, frac};
  ets_s128 offset = (ets_s128)ets_time_to_units(magnitude) << FINE_SHIFT;
  ets_s128 base = master_fine(at_ps);
  int index = segment_count - 1;
  add_segment(at_ps, segments[index].incr, negative ? base - offset : base + offset);
}

void ets_dpi_master_at(long long at_ps, unsigned long long *sec, unsigned *ns, unsigned *frac) {
  time_out(master_fine(at_ps), sec, ns, frac);
}

// Arrival of an SFD sampled at an edge, as target 1 defines it
void ets_dpi_master_arrival(long long edge_ps, int lane, unsigned byte_time, unsigned phy_latency,
                            unsigned long long *sec, unsigned *ns, unsigned *frac) {
  ets_s128 fine = master_fine(edge_ps);
  fine += ((ets_s128)lane * byte_time - (ets_s128)phy_latency) << FINE_SHIFT;
  time_out(fine < 0 ? 0 : fine, sec, ns, frac);
}

// Time plus or minus an offset, clamped at zero
void ets_dpi_time_offset(unsigned long long sec, unsigned ns, unsigned frac, int negative,
                         unsigned long long offset_sec, unsigned offset_ns, unsigned offset_frac,
                         unsigned long long *out_sec, unsigned *out_ns, unsigned *out_frac) {
  ets_time base = {sec, ns, frac};
  ets_time offset = {offset_sec, offset_ns, offset_frac};
  ets_s128 units = (ets_s128)ets_time_to_units(base);
  ets_s128 step = (ets_s128)ets_time_to_units(offset);
  units = negative ? units - step : units + step;
  time_out((units < 0 ? 0 : units) << FINE_SHIFT, out_sec, out_ns, out_frac);
}

#ifdef __cplusplus
}
#endif
