/* Checker reference model */

#include <stdint.h>
#include <string.h>

/* Keep C names when the harness compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;
typedef __int128 s128;

#define NUM_PORTS 8
#define NUM_BANKS 2
#define GCL_DEPTH 256
#define NS_PER_SEC 1000000000ULL
#define PREAMBLE_BYTES 7
#define HEAD_BYTES 8
#define LAST_CLOSE_MAX ((1 << 22) - 1)

enum { WIN_OPEN = 0, WIN_CLOSED = 1, WIN_ALWAYS_OPEN = 2, WIN_NONE = 3 };

struct gcl {
  uint32_t cycle;
  uint32_t length;
  uint8_t gates[GCL_DEPTH];
  uint32_t interval[GCL_DEPTH];
};

static struct gcl lists[NUM_PORTS][NUM_BANKS];

/* Schedule lists and cycle times */
void ets_ref_gcl_entry(int port, int bank, int index, int gates, unsigned interval) {
  lists[port][bank].gates[index] = (uint8_t)gates;
  lists[port][bank].interval[index] = interval;
}

void ets_ref_gcl_config(int port, int bank, int length, unsigned cycle) {
  lists[port][bank].length = (uint32_t)length;
  lists[port][bank].cycle = cycle;
}

/* Exact quotient and remainder of an elapsed time in 1/256 ns */
static void phase_of(u128 elapsed, uint64_t cycle, uint64_t *quotient, uint64_t *remainder) {
  u128 whole = elapsed >> 8;
  *quotient = (uint64_t)(whole / cycle);
  *remainder = (uint64_t)((whole % cycle) * 256 + (elapsed & 255));
}

void ets_ref_phase(int port, int bank, uint64_t elapsed_high, uint64_t elapsed_low,
                   uint64_t *quotient, uint64_t *remainder) {
  u128 elapsed = ((u128)elapsed_high << 64) | elapsed_low;
  phase_of(elapsed, lists[port][bank].cycle, quotient, remainder);
}

/* Gate lookup: entry, gate bit and the run of equal gate bits around the
   phase, in ns; a class with one gate value over the whole cycle gets 0
   and the cycle time */
struct window {
  int entry;
  int gate;
  int kind;
  int64_t open;
  int64_t close;
};

static struct window lookup(int port, int bank, int tclass, uint64_t remainder) {
  const struct gcl *list = &lists[port][bank];
  int64_t offset[GCL_DEPTH + 1];
  int reachable = 0;
  int64_t position = 0;
  uint64_t whole = remainder >> 8;
  struct window result = {0, 0, WIN_CLOSED, 0, 0};
  int index;

  /* Clip the list at the cycle time */
  for (index = 0; index < (int)list->length; index++) {
    if (position >= (int64_t)list->cycle) break;
    offset[index] = position;
    position += list->interval[index];
    reachable++;
  }
  offset[reachable] = list->cycle;

  /* Entry with the largest start at or before the remainder */
  for (index = 0; index < reachable; index++) {
    if ((uint64_t)offset[index] <= whole) result.entry = index;
  }

  int open_count = 0;
  for (index = 0; index < reachable; index++) open_count += (list->gates[index] >> tclass) & 1;
  result.gate = (list->gates[result.entry] >> tclass) & 1;
  if (open_count == 0 || open_count == reachable) {
    result.kind = open_count ? WIN_ALWAYS_OPEN : WIN_CLOSED;
    result.close = list->cycle;
    return result;
  }

  /* Walk back and forward over entries with the same gate bit, wrapping
     at the cycle */
  int value = result.gate;
  int first = result.entry;
  int64_t shift_back = 0;
  for (;;) {
    int previous = first == 0 ? reachable - 1 : first - 1;
    if (((list->gates[previous] >> tclass) & 1) != value) break;
    if (first == 0) shift_back -= list->cycle;
    first = previous;
  }
  int last = result.entry;
  int64_t shift_forward = 0;
  for (;;) {
    int next = last == reachable - 1 ? 0 : last + 1;
    if (((list->gates[next] >> tclass) & 1) != value) break;
    if (next == 0) shift_forward += list->cycle;
    last = next;
  }
  result.kind = value ? WIN_OPEN : WIN_CLOSED;
  result.open = offset[first] + shift_back;
  result.close = offset[last + 1] + shift_forward;
  return result;
}

void ets_ref_gate(int port, int bank, int tclass, uint64_t remainder, int *entry, int *gate,
                  int *kind, int *open, int *close) {
  struct window found = lookup(port, bank, tclass, remainder);
  *entry = found.entry;
  *gate = found.gate;
  *kind = found.kind;
  *open = (int)found.open;
  *close = (int)found.close;
}

/* Absolute time in 1/65536 ns */
static s128 absolute(uint64_t sec, uint32_t ns, uint32_t frac) {
  return (s128)(((u128)sec * NS_PER_SEC + ns) << 16) + frac;
}

/* New window of a class at the switch, with its close in 1/256 ns after
   the switch; WIN_NONE when the new base time is after the switch */
static void switch_window(int port, int tclass, int oper_bank, s128 next_base, s128 change,
                          int *kind, int64_t *close) {
  s128 since = change - next_base;
  uint64_t quotient, remainder;
  *kind = WIN_NONE;
  *close = 0;
  if (since < 0 || lists[port][!oper_bank].cycle == 0) return;
  phase_of((u128)(since >> 8), lists[port][!oper_bank].cycle, &quotient, &remainder);
  struct window found = lookup(port, !oper_bank, tclass, remainder);
  *kind = found.kind;
  if (found.kind == WIN_OPEN) *close = found.close * 256 - (int64_t)remainder;
}

void ets_ref_switch(int port, int tclass, int oper_bank, uint64_t next_sec, int next_ns,
                    int next_frac, uint64_t switch_sec, int switch_ns, int switch_frac, int *kind,
                    int64_t *close) {
  switch_window(port, tclass, oper_bank,
                absolute(next_sec, (uint32_t)next_ns, (uint32_t)next_frac),
                absolute(switch_sec, (uint32_t)switch_ns, (uint32_t)switch_frac), kind, close);
}

/* Last step of the master time, in 1/65536 ns */
static s128 step_offset = 0;

void ets_ref_step(int negative, uint64_t sec, int ns, int frac) {
  s128 magnitude = absolute(sec, (uint32_t)ns, (uint32_t)frac);
  step_offset = negative ? -magnitude : magnitude;
}

static int key_less(int epoch_a, s128 a, int epoch_b, s128 b) {
  if (epoch_a != epoch_b) return ((epoch_b - epoch_a) & 15) < 8;
  return a < b;
}

/* Expected verdict of one frame. Every first-bit quantity is taken at the
   first preamble byte, 7 byte times before the SFD stamp. */
void ets_ref_check(int port, int tclass, int epoch, uint64_t sec, int ns, int frac,
                   int oper_valid, int oper_bank, uint64_t oper_sec, int oper_ns, int oper_frac,
                   int next_valid, uint64_t next_sec, int next_ns, int next_frac,
                   int switch_epoch, uint64_t switch_sec, int switch_ns, int switch_frac,
                   int switched, int length, int byte_time, int guard_ns,
                   int *unscheduled, uint64_t *quotient, uint64_t *remainder, int *entry,
                   int *gate, int *kind, int *open, int *close, int *gate_closed, int *guard,
                   int *last_kind, int *last_entry, int *last_close) {
  s128 first_bit = absolute(sec, (uint32_t)ns, (uint32_t)frac) - (s128)PREAMBLE_BYTES * byte_time;
  s128 oper_base = absolute(oper_sec, (uint32_t)oper_ns, (uint32_t)oper_frac);
  s128 next_base = absolute(next_sec, (uint32_t)next_ns, (uint32_t)next_frac);
  s128 change = absolute(switch_sec, (uint32_t)switch_ns, (uint32_t)switch_frac);
  int before = key_less(epoch, first_bit, switch_epoch, change);
  int use_next = next_valid && (switched || !before);
  int bank = use_next ? !oper_bank : oper_bank;
  s128 base = use_next ? next_base : oper_base;
  s128 elapsed = (first_bit - base) >> 8;

  *unscheduled = 0;
  *quotient = 0;
  *remainder = 0;
  *entry = 0;
  *gate = 0;
  *kind = WIN_NONE;
  *open = 0;
  *close = 0;
  *gate_closed = 0;
  *guard = 0;
  *last_kind = WIN_NONE;
  *last_entry = 0;
  *last_close = 0;
  if ((!use_next && !oper_valid) || first_bit < base || elapsed >= ((s128)1 << 72)) {
    *unscheduled = 1;
    return;
  }

  phase_of((u128)elapsed, lists[port][bank].cycle, quotient, remainder);
  struct window first = lookup(port, bank, tclass, *remainder);
  *entry = first.entry;
  *gate = first.gate;
  *kind = first.kind;
  *open = (int)first.open;
  *close = (int)first.close;
  *gate_closed = first.kind == WIN_CLOSED;

  /* Span end and guard band, in 1/256 ns from the first bit's cycle; the
     span runs from the first preamble byte to the end of the FCS */
  s128 duration = ((s128)(length + HEAD_BYTES) * byte_time) >> 8;
  s128 guarded = duration + (s128)guard_ns * 256;
  s128 start = (s128)*remainder;
  int late = first.kind == WIN_OPEN && start + guarded > (s128)first.close * 256;

  /* Last bit: the end of the FCS, in the first bit's bank */
  uint64_t last_quotient, last_remainder;
  phase_of((u128)(elapsed + duration), lists[port][bank].cycle, &last_quotient, &last_remainder);
  struct window final = lookup(port, bank, tclass, last_remainder);
  int64_t last_phase = (int64_t)(last_remainder >> 8);
  *last_kind = final.kind;
  *last_entry = final.entry;
  if (final.kind == WIN_OPEN || final.kind == WIN_CLOSED) {
    int64_t until = final.close - last_phase;
    *last_close = (int)(until > LAST_CLOSE_MAX ? LAST_CLOSE_MAX : until);
  }

  /* A first bit of an older epoch than the switch time is moved by the last
     step before its distance to the switch is taken */
  s128 moved = epoch != switch_epoch ? first_bit + step_offset : first_bit;
  int pending = next_valid && !switched && before && change - moved >= 0;
  if (pending) {
    s128 delta = (change - moved) >> 8;
    int reaches = first.kind == WIN_ALWAYS_OPEN ||
                  (first.kind == WIN_OPEN && (s128)first.close * 256 >= start + delta);
    if (guarded > delta && reaches) {
      /* Span or guard band runs past the switch: the new window open at
         the switch must hold the guard end */
      int kind;
      int64_t close;
      switch_window(port, tclass, oper_bank, next_base, change, &kind, &close);
      if (kind == WIN_OPEN)
        late = guarded - delta > close;
      else
        late = kind == WIN_CLOSED;
    }
  }
  *guard = late;
}

#ifdef __cplusplus
}
#endif
