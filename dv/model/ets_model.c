// Elmshorn-TSN reference model

#include "ets_model.h"

#include <string.h>

#define UNITS_PER_NS ((ets_u128)1 << ETS_FRAC_BITS)

// Timestamp conversion

ets_u128 ets_time_to_units(ets_time t) {
  ets_u128 ns = (ets_u128)t.sec * ETS_NS_PER_SEC + t.ns;
  return (ns << ETS_FRAC_BITS) | (t.frac & 0xffffu);
}

ets_time ets_units_to_time(ets_u128 units) {
  ets_time t;
  ets_u128 ns = units >> ETS_FRAC_BITS;
  t.frac = (uint32_t)(units & 0xffffu);
  t.sec = (uint64_t)(ns / ETS_NS_PER_SEC);
  t.ns = (uint32_t)(ns % ETS_NS_PER_SEC);
  return t;
}

int ets_time_valid(ets_time t) {
  return t.ns < ETS_NS_PER_SEC && t.frac <= 0xffffu && t.sec < ((uint64_t)1 << 48);
}

ets_u128 ets_counter_units(ets_u128 start_units, uint64_t incr, uint64_t cycles) {
  ets_u128 fine = (start_units << (ETS_INCR_FRAC_BITS - ETS_FRAC_BITS)) + (ets_u128)incr * cycles;
  return fine >> (ETS_INCR_FRAC_BITS - ETS_FRAC_BITS);
}

int ets_time_step(ets_time t, int negative, ets_time magnitude, ets_time *out) {
  ets_u128 base = ets_time_to_units(t);
  ets_u128 delta = ets_time_to_units(magnitude);
  if (negative) {
    if (delta > base) return -1;
    *out = ets_units_to_time(base - delta);
  } else {
    *out = ets_units_to_time(base + delta);
  }
  return 0;
}

// Elapsed time

ets_elapsed_status ets_elapsed(ets_time t, ets_time base, ets_u128 *elapsed) {
  ets_u128 now = ets_time_to_units(t);
  ets_u128 start = ets_time_to_units(base);
  if (now < start) return ETS_ELAPSED_BEFORE;
  ets_u128 value = (now - start) >> (ETS_FRAC_BITS - ETS_ELAPSED_FRAC_BITS);
  if (value >> ETS_ELAPSED_BITS) return ETS_ELAPSED_OVERFLOW;
  *elapsed = value;
  return ETS_ELAPSED_OK;
}

// Cycle time from numerator and denominator in seconds

ets_cycle_status ets_cycle_from_ratio(uint32_t numerator, uint32_t denominator, uint32_t *cycle_ns) {
  if (denominator == 0) return ETS_CYCLE_ZERO_DENOM;
  ets_u128 scaled = (ets_u128)numerator * ETS_NS_PER_SEC;
  if (scaled % denominator != 0) return ETS_CYCLE_NOT_WHOLE_NS;
  ets_u128 cycle = scaled / denominator;
  if (cycle < 1 || cycle > ETS_CYCLE_MAX) return ETS_CYCLE_RANGE;
  *cycle_ns = (uint32_t)cycle;
  return ETS_CYCLE_OK;
}

// Phase by plain division

int ets_phase_exact(ets_u128 elapsed, uint32_t cycle_ns, ets_phase *out) {
  if (cycle_ns == 0 || (elapsed >> ETS_ELAPSED_BITS)) return -1;
  uint64_t whole = (uint64_t)(elapsed >> ETS_ELAPSED_FRAC_BITS);
  uint64_t fraction = (uint64_t)(elapsed & 0xffu);
  out->quotient = whole / cycle_ns;
  out->remainder = ((whole % cycle_ns) << ETS_ELAPSED_FRAC_BITS) | fraction;
  return 0;
}

// Phase by reciprocal, product and one correction

static unsigned bit_length(uint64_t value) {
  unsigned bits = 0;
  while (value) {
    bits++;
    value >>= 1;
  }
  return bits;
}

// Take floor(a * b / 2^shift) for a below 2^64, b below 2^66 and shift at least 64
static ets_u128 mul_shift(uint64_t a, ets_u128 b, unsigned shift) {
  uint64_t b_low = (uint64_t)b;
  uint64_t b_high = (uint64_t)(b >> 64);
  ets_u128 low_product = (ets_u128)a * b_low;
  ets_u128 high_product = (ets_u128)a * b_high + (low_product >> 64);
  return high_product >> (shift - 64);
}

int ets_phase_recip(ets_u128 elapsed, uint32_t cycle_ns, ets_phase *out, ets_recip_trace *trace) {
  if (cycle_ns == 0 || (elapsed >> ETS_ELAPSED_BITS)) return -1;
  uint64_t whole = (uint64_t)(elapsed >> ETS_ELAPSED_FRAC_BITS);
  uint64_t fraction = (uint64_t)(elapsed & 0xffu);
  ets_recip_trace local;
  ets_recip_trace *t = trace ? trace : &local;

  t->bits = bit_length(cycle_ns);
  t->k = 63 + t->bits;
  t->reciprocal = ((ets_u128)1 << t->k) / cycle_ns;
  t->q0 = (uint64_t)mul_shift(whole, t->reciprocal, t->k);

  // Keep only the low 32 bits of the remainder, as the datapath does
  uint32_t r0 = (uint32_t)whole - (uint32_t)(t->q0 * (uint64_t)cycle_ns);
  t->r0 = r0;
  t->corrected = r0 >= cycle_ns;
  out->quotient = t->q0 + (t->corrected ? 1 : 0);
  uint32_t r = t->corrected ? r0 - cycle_ns : r0;
  out->remainder = ((uint64_t)r << ETS_ELAPSED_FRAC_BITS) | fraction;
  return 0;
}

// Gate list preprocessing

int ets_gcl_load(ets_gcl *list, const uint8_t *gates, const uint32_t *intervals, uint32_t length,
                 uint32_t cycle_ns) {
  if (length < 1 || length > ETS_GCL_DEPTH || cycle_ns < 1 || cycle_ns > ETS_CYCLE_MAX) return -1;
  memset(list, 0, sizeof(*list));
  list->cycle_ns = cycle_ns;
  list->length = length;
  uint64_t offset = 0;
  uint32_t reachable = 0;
  for (uint32_t i = 0; i < length; i++) {
    list->gates[i] = gates[i];
    list->interval[i] = intervals[i];
    list->offset[i] = offset;
    if (offset < cycle_ns) reachable = i + 1;
    offset += intervals[i];
  }

  // Clip at the cycle time so the last reachable entry ends there
  list->reachable = reachable;
  list->offset[reachable] = cycle_ns;
  return 0;
}

static int gate_bit(const ets_gcl *list, uint32_t entry, unsigned tclass) {
  return (list->gates[entry] >> tclass) & 1u;
}

// Duration of an entry after clipping; zero for an entry that covers no time
static uint64_t entry_span(const ets_gcl *list, uint32_t entry) {
  return list->offset[entry + 1] > list->offset[entry] ? list->offset[entry + 1] - list->offset[entry] : 0;
}

int ets_gcl_lookup(const ets_gcl *list, unsigned tclass, uint64_t remainder, ets_gate_result *out) {
  if (tclass >= ETS_NUM_CLASSES || list->reachable == 0) return -1;
  if ((remainder >> ETS_ELAPSED_FRAC_BITS) >= list->cycle_ns) return -1;

  // Take the last entry whose start is at or below the remainder
  uint32_t entry = 0;
  for (uint32_t i = 0; i < list->reachable; i++) {
    if (((ets_u128)list->offset[i] << ETS_ELAPSED_FRAC_BITS) <= remainder) entry = i;
  }
  out->entry = entry;
  out->gate = gate_bit(list, entry, tclass);
  out->open_ns = 0;
  out->close_ns = list->cycle_ns;

  // Same gate bit over the whole cycle; entries that cover no time do not count
  uint32_t differing = 0;
  for (uint32_t i = 0; i < list->reachable; i++)
    differing += entry_span(list, i) != 0 && gate_bit(list, i, tclass) != out->gate;
  if (differing == 0) {
    out->kind = out->gate ? ETS_WIN_ALWAYS_OPEN : ETS_WIN_CLOSED;
    return 0;
  }

  // Walk back to the run start, into the previous cycle if the run wraps
  uint32_t first = entry;
  uint64_t back = 0;
  for (;;) {
    uint32_t previous = first == 0 ? list->reachable - 1 : first - 1;
    uint64_t previous_back = first == 0 ? back + list->cycle_ns : back;
    if (entry_span(list, previous) != 0 && gate_bit(list, previous, tclass) != out->gate) break;
    first = previous;
    back = previous_back;
  }

  // Walk forward to the run end, wrapping into the next cycle
  uint32_t last = entry;
  uint64_t wrap = 0;
  for (;;) {
    uint32_t next = last + 1;
    uint64_t next_wrap = wrap;
    if (next == list->reachable) {
      next = 0;
      next_wrap += list->cycle_ns;
    }
    if (entry_span(list, next) != 0 && gate_bit(list, next, tclass) != out->gate) break;
    last = next;
    wrap = next_wrap;
  }
  out->kind = out->gate ? ETS_WIN_OPEN : ETS_WIN_CLOSED;
  out->open_ns = list->offset[first] - back;
  out->close_ns = list->offset[last + 1] + wrap;
  return 0;
}

// Schedule change

int ets_switch_time(const ets_schedule *sched, ets_time change, ets_time *t_switch) {
  if (!sched->oper_valid) {
    *t_switch = change;
    return 0;
  }
  ets_u128 base = ets_time_to_units(sched->oper_base);
  ets_u128 at = ets_time_to_units(change);
  if (at <= base) {
    *t_switch = sched->oper_base;
    return 0;
  }
  ets_u128 cycle = (ets_u128)sched->oper.cycle_ns * UNITS_PER_NS;
  ets_u128 cycles = (at - base + cycle - 1) / cycle;
  *t_switch = ets_units_to_time(base + cycles * cycle);
  return 0;
}

// Verdicts

ets_u128 ets_duration_units(uint32_t bytes, uint32_t byte_time) {
  return (ets_u128)bytes * byte_time;
}

uint64_t ets_frame_duration(uint32_t length, uint32_t byte_time) {
  return (uint64_t)(ets_duration_units(8 + length, byte_time) >> (ETS_FRAC_BITS - ETS_ELAPSED_FRAC_BITS));
}

// Distances of 2^33 or more to a switch count as far
#define SWITCH_FAR ((ets_u128)1 << 33)

static int phase_at(ets_time base, const ets_gcl *list, ets_u128 at_units, ets_phase *phase) {
  ets_u128 elapsed;
  if (ets_elapsed(ets_units_to_time(at_units), base, &elapsed) != ETS_ELAPSED_OK) return -1;
  return ets_phase_exact(elapsed, list->cycle_ns, phase);
}

// New list's window of a class at T_switch, close in 1/256 ns after T_switch
static ets_window_kind switch_window(const ets_schedule *sched, unsigned tclass, ets_u128 *close) {
  ets_phase phase;
  ets_gate_result gate;
  ets_u128 switch_at = ets_time_to_units(sched->t_switch);
  *close = 0;
  if (ets_time_to_units(sched->next_base) > switch_at) return ETS_WIN_NONE;
  if (phase_at(sched->next_base, &sched->next, switch_at, &phase) != 0) return ETS_WIN_NONE;
  if (ets_gcl_lookup(&sched->next, tclass, phase.remainder, &gate) != 0) return ETS_WIN_NONE;
  if (gate.kind == ETS_WIN_OPEN) *close = ((ets_u128)gate.close_ns << ETS_ELAPSED_FRAC_BITS) - phase.remainder;
  return gate.kind;
}

int ets_check_frame(const ets_schedule *sched, const ets_check_cfg *cfg, const ets_frame_desc *frame,
                    ets_verdict *out) {
  memset(out, 0, sizeof(*out));
  out->gate.kind = ETS_WIN_NONE;
  out->last_gate.kind = ETS_WIN_NONE;
  ets_u128 sfd = ets_time_to_units(frame->t_sfd);
  ets_u128 lead = ets_duration_units(7, cfg->byte_time);
  ets_u128 first_bit = sfd - lead;
  out->span_end_units = sfd + ets_duration_units(1 + frame->length, cfg->byte_time);
  unsigned tclass = frame->tclass & 7u;
  if (sfd < lead) {
    out->unscheduled = 1;
    return 0;
  }

  // Pick the bank the first bit falls in
  ets_u128 switch_at = ets_time_to_units(sched->t_switch);
  int use_next = sched->next_valid && first_bit >= switch_at;
  if (!use_next && !sched->oper_valid) {
    out->unscheduled = 1;
    return 0;
  }
  const ets_gcl *list = use_next ? &sched->next : &sched->oper;
  ets_time base = use_next ? sched->next_base : sched->oper_base;
  out->new_bank = use_next;
  if (ets_elapsed(ets_units_to_time(first_bit), base, &out->elapsed) != ETS_ELAPSED_OK ||
      ets_phase_exact(out->elapsed, list->cycle_ns, &out->first) != 0) {
    out->unscheduled = 1;
    return 0;
  }
  ets_gcl_lookup(list, tclass, out->first.remainder, &out->gate);

  // Gate at the first bit
  if (out->gate.kind == ETS_WIN_CLOSED) out->kinds |= ETS_KIND_GATE_CLOSED;

  // Guard in 1/256 ns from the start of the first bit's cycle, with R and D rounded down
  ets_u128 duration = ets_frame_duration(frame->length, cfg->byte_time);
  ets_u128 guard = (ets_u128)cfg->guard_ns[tclass] << ETS_ELAPSED_FRAC_BITS;
  ets_u128 remainder = out->first.remainder;
  ets_u128 close = (ets_u128)out->gate.close_ns << ETS_ELAPSED_FRAC_BITS;
  int pending = sched->next_valid && !use_next;
  ets_u128 delta = pending ? (switch_at - first_bit) >> (ETS_FRAC_BITS - ETS_ELAPSED_FRAC_BITS) : 0;
  int reaches = out->gate.kind == ETS_WIN_ALWAYS_OPEN || (out->gate.kind == ETS_WIN_OPEN && close >= remainder + delta);
  int switch_rule = pending && delta < SWITCH_FAR && duration + guard > delta && reaches;
  if (out->gate.kind == ETS_WIN_OPEN && !switch_rule && remainder + duration + guard > close)
    out->kinds |= ETS_KIND_GUARD;

  // Past the switch the window closes where the new list's window at T_switch closes
  if (switch_rule) {
    ets_u128 switch_close;
    ets_window_kind kind = switch_window(sched, tclass, &switch_close);
    if (kind == ETS_WIN_CLOSED) out->kinds |= ETS_KIND_GUARD;
    if (kind == ETS_WIN_OPEN && duration + guard - delta > switch_close) out->kinds |= ETS_KIND_GUARD;
  }

  // Last bit against the first bit's bank, base and cycle time, even past a pending switch
  ets_u128 last_elapsed = out->elapsed + duration;
  ets_u128 cycle = (ets_u128)list->cycle_ns << ETS_ELAPSED_FRAC_BITS;
  out->last.quotient = (uint64_t)(last_elapsed / cycle);
  out->last.remainder = (uint64_t)(last_elapsed % cycle);
  ets_gcl_lookup(list, tclass, out->last.remainder, &out->last_gate);
  if (out->last_gate.kind == ETS_WIN_OPEN || out->last_gate.kind == ETS_WIN_CLOSED) {
    uint64_t to_close = out->last_gate.close_ns - (out->last.remainder >> ETS_ELAPSED_FRAC_BITS);
    out->last_close = to_close > ETS_LAST_CLOSE_MAX ? ETS_LAST_CLOSE_MAX : (uint32_t)to_close;
  }

  // Stream window, early when nearer its start than its end
  if (cfg->stream_hit) {
    uint64_t cycle_units = (uint64_t)list->cycle_ns << ETS_ELAPSED_FRAC_BITS;
    uint64_t offset = ((uint64_t)cfg->stream_offset_ns << ETS_ELAPSED_FRAC_BITS) % cycle_units;
    uint64_t length = (uint64_t)cfg->stream_length_ns << ETS_ELAPSED_FRAC_BITS;
    uint64_t into = (out->first.remainder + cycle_units - offset) % cycle_units;
    if (into >= length) {
      uint64_t after_end = into - length;
      uint64_t before_start = cycle_units - into;
      out->kinds |= after_end < before_start ? ETS_KIND_STREAM_LATE : ETS_KIND_STREAM_EARLY;
    }
  }
  return 0;
}

// Record layouts, MSB first

static const ets_field word0_fields[] = {
    {"seq", 32},          {"errors", 8}, {"violation", 1}, {"truncated", 1},
    {"discontinuity", 1}, {"unlocked", 1}, {"epoch", 4},  {"reserved", 1},
    {"port", 3},          {"units", 4},  {"rec_type", 8}, {0, 0}};

static const ets_field capture_fields[] = {
    {"stream_id", 12}, {"kinds", 8},       {"vid", 12},   {"drops", 32},    {"tags", 2},
    {"ptp", 1},        {"pcp", 3},         {"tclass", 3}, {"captured", 9},  {"length", 14},
    {"stream_hit", 1}, {"unscheduled", 1}, {"ns", 30},    {"frac", 16},     {"sec", 48},
    {"word0", 64},     {0, 0}};

static const ets_field detail_fields[] = {
    {"xtap_latency", 32}, {"guard", 16},       {"last_entry", 8},  {"entry", 8},
    {"window_close", 32}, {"window_open", 32}, {"last_close", 22}, {"last_window_kind", 2},
    {"window_kind", 2},   {"remainder", 38},   {"cycle", 64},      {0, 0}};

static const ets_field step_fields[] = {
    {"offset_sec", 48}, {"offset_frac", 16}, {"reserved", 3},     {"offset_negative", 1},
    {"offset_ns", 30},  {"master_ns", 30},   {"master_sec", 48}, {"master_frac", 16},
    {"word0", 64},      {0, 0}};

static const ets_field *layout_fields(ets_layout_id id) {
  switch (id) {
    case ETS_LAYOUT_WORD0: return word0_fields;
    case ETS_LAYOUT_CAPTURE: return capture_fields;
    case ETS_LAYOUT_DETAIL: return detail_fields;
    case ETS_LAYOUT_STEP: return step_fields;
  }
  return 0;
}

unsigned ets_layout_bits(ets_layout_id id) {
  unsigned bits = 0;
  for (const ets_field *f = layout_fields(id); f && f->name; f++) bits += f->width;
  return bits;
}

// Find a field's LSB position; word0 fields are reachable by name inside a header
static int field_position(ets_layout_id id, const char *name, unsigned *lsb, unsigned *width) {
  const ets_field *fields = layout_fields(id);
  unsigned position = ets_layout_bits(id);
  for (const ets_field *f = fields; f && f->name; f++) {
    position -= f->width;
    if (strcmp(f->name, name) == 0) {
      *lsb = position;
      *width = f->width;
      return 0;
    }
  }
  if (id != ETS_LAYOUT_WORD0 && id != ETS_LAYOUT_DETAIL) return field_position(ETS_LAYOUT_WORD0, name, lsb, width);
  return -1;
}

int ets_field_set(ets_layout_id id, uint8_t *bytes, const char *name, ets_u128 value) {
  unsigned lsb, width;
  if (field_position(id, name, &lsb, &width) != 0) return -1;
  if (width < 128 && (value >> width)) return -2;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint8_t mask = (uint8_t)(1u << (bit & 7u));
    if ((value >> i) & 1u)
      bytes[bit >> 3] |= mask;
    else
      bytes[bit >> 3] &= (uint8_t)~mask;
  }
  return 0;
}

int ets_field_get(ets_layout_id id, const uint8_t *bytes, const char *name, ets_u128 *value) {
  unsigned lsb, width;
  if (field_position(id, name, &lsb, &width) != 0) return -1;
  ets_u128 result = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((bytes[bit >> 3] >> (bit & 7u)) & 1u) result |= (ets_u128)1 << i;
  }
  *value = result;
  return 0;
}

unsigned ets_capture_units(unsigned captured) {
  return 1 + (captured + ETS_UNIT_BYTES - 1) / ETS_UNIT_BYTES;
}

// Loss accounting

void ets_loss_reset(ets_loss *loss) { memset(loss, 0, sizeof(*loss)); }

void ets_loss_discard(ets_loss *loss, unsigned port, uint32_t drops, int discontinuity) {
  loss->pending[port] += 1 + (uint64_t)drops;
  loss->discontinuity[port] |= discontinuity;
}

void ets_loss_pass(ets_loss *loss, unsigned port, uint32_t *drops, int *discontinuity) {
  uint64_t total = *drops + loss->pending[port];
  *drops = total > 0xffffffffull ? 0xffffffffu : (uint32_t)total;
  *discontinuity |= loss->discontinuity[port];
  loss->pending[port] = 0;
  loss->discontinuity[port] = 0;
}

// Ring space with free-running byte pointers

uint32_t ets_ring_free(const ets_ring *ring) {
  uint32_t size = 1u << ring->size_log2;
  uint32_t used = ring->head - ring->tail;
  return used >= size ? 0 : size - used;
}

int ets_ring_fits(const ets_ring *ring, uint32_t bytes) { return bytes <= ets_ring_free(ring); }

// Frame check sequence

uint32_t ets_crc32(const uint8_t *data, uint32_t length) {
  uint32_t crc = 0xffffffffu;
  for (uint32_t i = 0; i < length; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xedb88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}
