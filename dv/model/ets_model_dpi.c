// Reference model calls for the testbench

#include <string.h>

#include "ets_model.h"

// Keep C linkage when the simulator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// Per-port model state
static ets_schedule schedules[ETS_NUM_PORTS];
static ets_check_cfg check_cfgs[ETS_NUM_PORTS];
static ets_loss capture_loss;

// Schedules replaced by later commits, kept for frames stamped before their switch
#define ETS_SCHED_HISTORY 8
static ets_schedule earlier[ETS_NUM_PORTS][ETS_SCHED_HISTORY];
static int earlier_count[ETS_NUM_PORTS];
static int keep_earlier[ETS_NUM_PORTS];

static ets_time time_of(unsigned long long sec, unsigned ns, unsigned frac) {
  ets_time t = {sec, ns, frac};
  return t;
}

static void time_out(ets_time t, unsigned long long *sec, unsigned *ns, unsigned *frac) {
  *sec = t.sec;
  *ns = t.ns;
  *frac = t.frac;
}

// Arrival in master time: edge time since master zero in ps, plus lane times, less latency
void ets_dpi_arrival(long long edge_ps, int lane, unsigned byte_time, unsigned phy_latency,
                     unsigned long long *sec, unsigned *ns, unsigned *frac) {
  ets_s128 units = ((ets_s128)edge_ps << ETS_FRAC_BITS) / 1000;
  units += (ets_s128)lane * byte_time;
  units -= phy_latency;
  if (units < 0) units = 0;
  time_out(ets_units_to_time((ets_u128)units), sec, ns, frac);
}

// Signed timestamp error in ps against an arrival, rounded toward zero
long long ets_dpi_time_error_ps(unsigned long long sec, unsigned ns, unsigned frac, unsigned long long arrival_sec,
                                unsigned arrival_ns, unsigned arrival_frac) {
  ets_s128 seen = (ets_s128)ets_time_to_units(time_of(sec, ns, frac));
  ets_s128 want = (ets_s128)ets_time_to_units(time_of(arrival_sec, arrival_ns, arrival_frac));
  return (long long)(((seen - want) * 1000) / 65536);
}

// Time plus a duration of bytes
void ets_dpi_add_bytes(unsigned long long sec, unsigned ns, unsigned frac, int bytes, unsigned byte_time,
                       unsigned long long *out_sec, unsigned *out_ns, unsigned *out_frac) {
  ets_s128 units = (ets_s128)ets_time_to_units(time_of(sec, ns, frac)) + (ets_s128)bytes * byte_time;
  if (units < 0) units = 0;
  time_out(ets_units_to_time((ets_u128)units), out_sec, out_ns, out_frac);
}

// Order of two keys: -1, 0 or 1, epochs compared as the specification says
int ets_dpi_key_compare(unsigned epoch_a, unsigned long long sec_a, unsigned ns_a, unsigned frac_a, unsigned epoch_b,
                        unsigned long long sec_b, unsigned ns_b, unsigned frac_b) {
  if ((epoch_a & 15u) != (epoch_b & 15u)) {
    unsigned ahead = (epoch_b - epoch_a) & 15u;
    return (ahead >= 1 && ahead <= 7) ? -1 : 1;
  }
  ets_u128 a = ets_time_to_units(time_of(sec_a, ns_a, frac_a));
  ets_u128 b = ets_time_to_units(time_of(sec_b, ns_b, frac_b));
  return a < b ? -1 : (a > b ? 1 : 0);
}

// Phase of an elapsed time given as high and low parts
int ets_dpi_phase(unsigned long long elapsed_high, unsigned long long elapsed_low, unsigned cycle,
                  unsigned long long *quotient, unsigned long long *remainder) {
  ets_u128 elapsed = ((ets_u128)elapsed_high << 64) | elapsed_low;
  ets_phase phase;
  if (ets_phase_exact(elapsed, cycle, &phase) != 0) return -1;
  *quotient = phase.quotient;
  *remainder = phase.remainder;
  return 0;
}

// Cycle time check at commit
int ets_dpi_cycle_status(unsigned numerator, unsigned denominator, unsigned *cycle) {
  return (int)ets_cycle_from_ratio(numerator, denominator, cycle);
}

// Schedules: which = 0 oper, 1 pending change
static uint8_t staged_gates[ETS_NUM_PORTS][2][ETS_GCL_DEPTH];
static uint32_t staged_intervals[ETS_NUM_PORTS][2][ETS_GCL_DEPTH];

void ets_dpi_sched_clear(int port) {
  memset(&schedules[port], 0, sizeof(schedules[port]));
  memset(&check_cfgs[port], 0, sizeof(check_cfgs[port]));
  earlier_count[port] = 0;
}

// Keep the schedules that later commits replace, so frames read back long
// after several switches are still checked against the list of their time.
// Only for tests without backward steps, since the choice is by time alone
void ets_dpi_sched_history(int port, int enable) {
  keep_earlier[port & 7] = enable != 0;
  earlier_count[port & 7] = 0;
}

// Schedule that serves a frame stamped at t. A kept schedule still holds the
// list it switched to, so it also takes frames up to 1 us past its switch,
// which covers a frame whose first bit is before the switch and SFD after it
static const ets_schedule *schedule_at(int port, ets_time t) {
  ets_u128 units = ets_time_to_units(t);
  for (int i = 0; i < earlier_count[port]; i++)
    if (earlier[port][i].next_valid &&
        units < ets_time_to_units(earlier[port][i].t_switch) + ((ets_u128)1000 << ETS_FRAC_BITS))
      return &earlier[port][i];
  return &schedules[port];
}

void ets_dpi_gcl_entry(int port, int which, int index, unsigned gates, unsigned interval) {
  staged_gates[port][which][index] = (uint8_t)gates;
  staged_intervals[port][which][index] = interval;
}

int ets_dpi_gcl_load(int port, int which, int length, unsigned cycle, unsigned long long base_sec, unsigned base_ns,
                     unsigned base_frac, unsigned long long change_sec, unsigned change_ns, unsigned change_frac) {
  ets_schedule *sched = &schedules[port];
  ets_gcl *list = which ? &sched->next : &sched->oper;
  if (ets_gcl_load(list, staged_gates[port][which], staged_intervals[port][which], (uint32_t)length, cycle) != 0)
    return -1;
  if (which) {
    sched->next_valid = 1;
    sched->next_base = time_of(base_sec, base_ns, base_frac);
    ets_switch_time(sched, time_of(change_sec, change_ns, change_frac), &sched->t_switch);
  } else {
    sched->oper_valid = 1;
    sched->oper_base = time_of(base_sec, base_ns, base_frac);
  }
  return 0;
}

// Commit a list as the host does: an earlier change has taken effect by now,
// so its list becomes oper, and the new one waits for its switch time
int ets_dpi_gcl_commit(int port, int length, unsigned cycle, unsigned long long base_sec, unsigned base_ns,
                       unsigned base_frac, unsigned long long change_sec, unsigned change_ns, unsigned change_frac) {
  ets_schedule *sched = &schedules[port];
  if (sched->next_valid && keep_earlier[port]) {
    if (earlier_count[port] == ETS_SCHED_HISTORY) {
      memmove(&earlier[port][0], &earlier[port][1], sizeof(earlier[port][0]) * (ETS_SCHED_HISTORY - 1));
      earlier_count[port]--;
    }
    earlier[port][earlier_count[port]++] = *sched;
  }
  if (sched->next_valid) {
    sched->oper = sched->next;
    sched->oper_base = sched->next_base;
    sched->oper_valid = 1;
    sched->next_valid = 0;
  }
  if (ets_gcl_load(&sched->next, staged_gates[port][1], staged_intervals[port][1], (uint32_t)length, cycle) != 0)
    return -1;
  sched->next_valid = 1;
  sched->next_base = time_of(base_sec, base_ns, base_frac);
  ets_switch_time(sched, time_of(change_sec, change_ns, change_frac), &sched->t_switch);
  return 0;
}

// The port has latched its switch: the new list serves every later frame
void ets_dpi_sched_promote(int port) {
  ets_schedule *sched = &schedules[port];
  earlier_count[port] = 0;
  if (!sched->next_valid) return;
  sched->oper = sched->next;
  sched->oper_base = sched->next_base;
  sched->oper_valid = 1;
  sched->next_valid = 0;
}

void ets_dpi_switch_time(int port, unsigned long long *sec, unsigned *ns, unsigned *frac) {
  time_out(schedules[port].t_switch, sec, ns, frac);
}

void ets_dpi_check_cfg(int port, unsigned byte_time, int tclass, unsigned guard_ns) {
  check_cfgs[port].byte_time = byte_time;
  check_cfgs[port].guard_ns[tclass & 7] = guard_ns;
}

unsigned ets_dpi_guard(int port, int tclass) { return check_cfgs[port & 7].guard_ns[tclass & 7]; }

// Port state for the stream and cross-tap models
const ets_schedule *ets_dpi_port_schedule(int port) { return &schedules[port & 7]; }

const ets_check_cfg *ets_dpi_port_check_cfg(int port) { return &check_cfgs[port & 7]; }

// Verdict of one frame
int ets_dpi_check(int port, unsigned long long sec, unsigned ns, unsigned frac, int length, int tclass,
                  unsigned *kinds, int *unscheduled, unsigned long long *quotient, unsigned long long *remainder,
                  int *entry, int *window_kind, unsigned *window_open, unsigned *window_close) {
  ets_frame_desc frame = {time_of(sec, ns, frac), (uint32_t)length, (unsigned)tclass};
  ets_verdict verdict;
  if (ets_check_frame(schedule_at(port, frame.t_sfd), &check_cfgs[port], &frame, &verdict) != 0) return -1;
  *kinds = verdict.kinds;
  *unscheduled = verdict.unscheduled;
  *quotient = verdict.first.quotient;
  *remainder = verdict.first.remainder;
  *window_kind = verdict.unscheduled ? ETS_WIN_NONE : (int)verdict.gate.kind;
  *entry = *window_kind == ETS_WIN_NONE ? 0 : (int)verdict.gate.entry;
  *window_open = *window_kind == ETS_WIN_OPEN || *window_kind == ETS_WIN_CLOSED ? (unsigned)verdict.gate.open_ns : 0;
  *window_close = *window_kind == ETS_WIN_NONE ? 0 : (unsigned)verdict.gate.close_ns;
  return 0;
}

// Last-bit result of one frame, as the violation details carry it
int ets_dpi_check_last(int port, unsigned long long sec, unsigned ns, unsigned frac, int length, int tclass,
                       int *last_kind, int *last_entry, unsigned *last_close, unsigned long long *last_quotient,
                       unsigned long long *last_remainder) {
  ets_frame_desc frame = {time_of(sec, ns, frac), (uint32_t)length, (unsigned)tclass};
  ets_verdict verdict;
  if (ets_check_frame(schedule_at(port, frame.t_sfd), &check_cfgs[port], &frame, &verdict) != 0) return -1;
  *last_kind = verdict.unscheduled ? ETS_WIN_NONE : (int)verdict.last_gate.kind;
  *last_entry = *last_kind == ETS_WIN_NONE ? 0 : (int)verdict.last_gate.entry;
  *last_close = *last_kind == ETS_WIN_NONE ? 0 : verdict.last_close;
  *last_quotient = verdict.last.quotient;
  *last_remainder = verdict.last.remainder;
  return 0;
}

// Distances in 1/256 ns that place a frame against its closes: guard end past
// the first-bit close (open window), last bit before its close (open run) and
// last bit after the start of its closed run. NOT_PLACED where a kind has none
#define NOT_PLACED ((long long)1 << 62)

int ets_dpi_margins(int port, unsigned long long sec, unsigned ns, unsigned frac, int length, int tclass,
                    long long *guard_over, long long *last_to_close, long long *last_from_open) {
  ets_frame_desc frame = {time_of(sec, ns, frac), (uint32_t)length, (unsigned)tclass};
  ets_verdict verdict;
  *guard_over = NOT_PLACED;
  *last_to_close = NOT_PLACED;
  *last_from_open = NOT_PLACED;
  if (ets_check_frame(schedule_at(port, frame.t_sfd), &check_cfgs[port], &frame, &verdict) != 0) return -1;
  if (verdict.unscheduled) return 0;
  long long duration = (long long)ets_frame_duration((uint32_t)length, check_cfgs[port].byte_time);
  long long guard = (long long)check_cfgs[port].guard_ns[tclass & 7] << ETS_ELAPSED_FRAC_BITS;
  if (verdict.gate.kind == ETS_WIN_OPEN)
    *guard_over = (long long)verdict.first.remainder + duration + guard -
                  ((long long)verdict.gate.close_ns << ETS_ELAPSED_FRAC_BITS);
  if (verdict.last_gate.kind == ETS_WIN_OPEN)
    *last_to_close = ((long long)verdict.last_gate.close_ns << ETS_ELAPSED_FRAC_BITS) - (long long)verdict.last.remainder;
  if (verdict.last_gate.kind == ETS_WIN_CLOSED)
    *last_from_open = (long long)verdict.last.remainder -
                      ((long long)(int32_t)(uint32_t)verdict.last_gate.open_ns << ETS_ELAPSED_FRAC_BITS);
  return 0;
}

// Capture loss accounting
void ets_dpi_loss_reset(void) { ets_loss_reset(&capture_loss); }

void ets_dpi_loss_discard(int port, unsigned drops, int discontinuity) {
  ets_loss_discard(&capture_loss, (unsigned)port, drops, discontinuity);
}

void ets_dpi_loss_pass(int port, unsigned *drops, int *discontinuity) {
  uint32_t value = *drops;
  ets_loss_pass(&capture_loss, (unsigned)port, &value, discontinuity);
  *drops = value;
}

#ifdef __cplusplus
}
#endif
