// Capture FIFO read side: trigger, loss accounting and ring room

#include <string.h>

#include "ets_model_trigger.h"

// Ring room as the ring writer reports it

uint32_t ets_ring_free_bytes(uint32_t used, uint32_t tail, uint32_t size_log2) {
  uint32_t size = 1u << size_log2;
  uint32_t room = (tail - used) & (size - 1u);
  if (room == 0) room = size;
  if ((used & (ETS_LINE_BYTES - 1u)) == 0) {
    return room < ETS_UNIT_BYTES ? 0 : (room - ETS_UNIT_BYTES) & ~(ETS_LINE_BYTES - 1u);
  }
  uint32_t whole = room & ~(ETS_LINE_BYTES - 1u);
  return whole < ETS_LINE_BYTES ? 0 : whole - ETS_LINE_BYTES;
}

// Fill a ring from head to a held tail with records of one size
uint32_t ets_ring_fill(uint32_t head, uint32_t tail, uint32_t size_log2, uint32_t record_bytes, uint32_t *count) {
  uint32_t written = 0;
  while (record_bytes <= ets_ring_free_bytes(head, tail, size_log2)) {
    head = (head + record_bytes) & ((1u << size_log2) - 1u);
    written++;
  }
  if (count) *count = written;
  return head;
}

// Trigger model

static void pass_head(ets_trig_model *model) {
  ets_trig_entry *entry = &model->fifo[model->head];
  uint32_t drops = entry->drops;
  int discontinuity = entry->discontinuity;
  if (!entry->step) ets_loss_pass(&model->loss, entry->port, &drops, &discontinuity);
  model->outcome[entry->seq % ETS_TRIG_HISTORY] = ETS_TRIG_PASSED;
  model->drops[entry->seq % ETS_TRIG_HISTORY] = drops;
  model->used_units -= entry->units;
  model->head = (model->head + 1) % ETS_TRIG_FIFO_RECORDS;
  model->count--;
}

static void discard_head(ets_trig_model *model) {
  ets_trig_entry *entry = &model->fifo[model->head];
  if (!entry->step) ets_loss_discard(&model->loss, entry->port, entry->drops, entry->discontinuity);
  model->outcome[entry->seq % ETS_TRIG_HISTORY] = ETS_TRIG_DISCARDED;
  model->used_units -= entry->units;
  model->head = (model->head + 1) % ETS_TRIG_FIFO_RECORDS;
  model->count--;
}

static int is_held(const ets_trig_entry *entry) { return !entry->step && !entry->released && !entry->marked; }

// Held records of the current armed period written after the one at offset
static unsigned held_after(const ets_trig_model *model, unsigned offset) {
  unsigned held = 0;
  for (unsigned i = offset + 1; i < model->count; i++) {
    const ets_trig_entry *entry = &model->fifo[(model->head + i) % ETS_TRIG_FIFO_RECORDS];
    held += is_held(entry) && entry->armed_period == model->armed_period;
  }
  return held;
}

// Apply each record's treatment at the head until the head record waits
static void read_side(ets_trig_model *model) {
  while (model->count > 0) {
    ets_trig_entry *entry = &model->fifo[model->head];
    int to_pass = entry->step || entry->released || model->state == ETS_TRIG_CONTINUOUS;
    if (to_pass) {
      if (model->read_hold) break;
      pass_head(model);
    } else if (entry->marked || model->state == ETS_TRIG_STOPPED) {
      discard_head(model);
    } else if (held_after(model, 0) >= model->pre ||
               ETS_TRIG_FIFO_UNITS - model->used_units < ETS_TRIG_FREE_MIN) {
      discard_head(model);
    } else {
      break;
    }
  }
}

static void arm_period(ets_trig_model *model) {
  model->state = ETS_TRIG_ARMED;
  model->armed_period++;
}

static void window_end(ets_trig_model *model) {
  if (model->rearm)
    arm_period(model);
  else
    model->state = ETS_TRIG_STOPPED;
}

// Release the newest N held records of the armed period and mark the older ones
static void fire(ets_trig_model *model) {
  unsigned kept = 0;
  for (unsigned i = model->count; i-- > 0;) {
    ets_trig_entry *entry = &model->fifo[(model->head + i) % ETS_TRIG_FIFO_RECORDS];
    if (!is_held(entry) || entry->armed_period != model->armed_period) continue;
    if (kept < model->pre) {
      entry->released = 1;
      kept++;
    } else {
      entry->marked = 1;
    }
  }
  model->fired++;
  model->post_left = model->post;
  model->state = ETS_TRIG_POST;
  if (model->post_left == 0) window_end(model);
}

void ets_trig_reset(ets_trig_model *model) {
  memset(model, 0, sizeof(*model));
  model->state = ETS_TRIG_CONTINUOUS;
}

void ets_trig_config(ets_trig_model *model, int triggered, int rearm, uint32_t kinds, uint32_t pre, uint32_t post) {
  int was_triggered = model->state != ETS_TRIG_CONTINUOUS;
  model->rearm = rearm;
  model->kinds = kinds;
  model->pre = pre;
  model->post = post;
  if (!triggered) {
    // Every record not yet decided passes, marked ones included
    for (unsigned i = 0; i < model->count; i++) {
      ets_trig_entry *entry = &model->fifo[(model->head + i) % ETS_TRIG_FIFO_RECORDS];
      entry->released = 1;
      entry->marked = 0;
    }
    model->state = ETS_TRIG_CONTINUOUS;
  } else if (!was_triggered) {
    arm_period(model);
  }
  read_side(model);
}

void ets_trig_arm(ets_trig_model *model) {
  if (model->state == ETS_TRIG_STOPPED) arm_period(model);
  read_side(model);
}

void ets_trig_read_hold(ets_trig_model *model, int hold) {
  model->read_hold = hold;
  read_side(model);
}

unsigned ets_trig_undecided(const ets_trig_model *model) { return model->count; }

void ets_trig_force(ets_trig_model *model) {
  if (model->state == ETS_TRIG_ARMED) fire(model);
  read_side(model);
}

uint32_t ets_trig_record(ets_trig_model *model, unsigned port, unsigned units, uint32_t kinds, int step,
                         uint32_t drops, int discontinuity) {
  ets_trig_entry *entry = &model->fifo[(model->head + model->count) % ETS_TRIG_FIFO_RECORDS];
  memset(entry, 0, sizeof(*entry));
  entry->seq = model->next_seq++;
  entry->port = port;
  entry->units = units;
  entry->kinds = kinds;
  entry->step = step;
  entry->drops = drops;
  entry->discontinuity = discontinuity;
  entry->armed_period = model->armed_period;
  entry->released = model->state == ETS_TRIG_CONTINUOUS;
  entry->marked = model->state == ETS_TRIG_STOPPED && !step;
  model->count++;
  model->used_units += units;
  model->outcome[entry->seq % ETS_TRIG_HISTORY] = ETS_TRIG_HELD;

  // Fire on a selected kind while armed, else count the record into the post window
  if (model->state == ETS_TRIG_ARMED && !step && (kinds & model->kinds)) {
    entry->released = 1;
    fire(model);
  } else if (model->state == ETS_TRIG_POST && !step) {
    entry->released = 1;
    if (--model->post_left == 0) window_end(model);
  }
  read_side(model);
  return entry->seq;
}

int ets_trig_outcome(const ets_trig_model *model, uint32_t seq, uint32_t *drops) {
  if (seq >= model->next_seq || model->next_seq - seq > ETS_TRIG_HISTORY) return ETS_TRIG_UNKNOWN;
  *drops = model->drops[seq % ETS_TRIG_HISTORY];
  return model->outcome[seq % ETS_TRIG_HISTORY];
}

int ets_trig_armed(const ets_trig_model *model) { return model->state == ETS_TRIG_ARMED; }

// Testbench calls

#ifdef __cplusplus
extern "C" {
#endif

static ets_trig_model trigger_model;
static ets_loss ledgers[ETS_LEDGERS];

void ets_dpi_trig_reset(void) { ets_trig_reset(&trigger_model); }

void ets_dpi_trig_config(int triggered, int rearm, unsigned kinds, unsigned pre, unsigned post) {
  ets_trig_config(&trigger_model, triggered, rearm, kinds, pre, post);
}

void ets_dpi_trig_arm(void) { ets_trig_arm(&trigger_model); }

void ets_dpi_trig_force(void) { ets_trig_force(&trigger_model); }

int ets_dpi_trig_record(int port, int units, unsigned kinds, int step) {
  return (int)ets_trig_record(&trigger_model, (unsigned)port, (unsigned)units, kinds, step, 0, 0);
}

// A record that carries drops of its own, such as losses at the SFD
int ets_dpi_trig_record_drops(int port, int units, unsigned kinds, unsigned drops) {
  return (int)ets_trig_record(&trigger_model, (unsigned)port, (unsigned)units, kinds, 0, drops, 0);
}

int ets_dpi_trig_outcome(int seq, unsigned *drops) {
  uint32_t value = 0;
  int outcome = ets_trig_outcome(&trigger_model, (uint32_t)seq, &value);
  *drops = value;
  return outcome;
}

int ets_dpi_trig_armed(void) { return ets_trig_armed(&trigger_model); }

int ets_dpi_trig_fired(void) { return (int)trigger_model.fired; }

void ets_dpi_trig_read_hold(int hold) { ets_trig_read_hold(&trigger_model, hold); }

int ets_dpi_trig_undecided(void) { return (int)ets_trig_undecided(&trigger_model); }

unsigned ets_dpi_ring_free_bytes(unsigned used, unsigned tail, unsigned size_log2) {
  return ets_ring_free_bytes(used, tail, size_log2);
}

unsigned ets_dpi_ring_fill(unsigned head, unsigned tail, unsigned size_log2, unsigned record_bytes,
                           unsigned *count) {
  uint32_t written = 0;
  uint32_t end = ets_ring_fill(head, tail, size_log2, record_bytes, &written);
  *count = written;
  return end;
}

// Loss ledgers of a ring: a record that is missing is discarded, one that is read passes
void ets_dpi_ledger_reset(int which) { ets_loss_reset(&ledgers[which]); }

void ets_dpi_ledger_discard(int which, int port, unsigned drops, int discontinuity) {
  ets_loss_discard(&ledgers[which], (unsigned)port, drops, discontinuity);
}

unsigned ets_dpi_ledger_pass(int which, int port, unsigned drops) {
  uint32_t value = drops;
  int discontinuity = 0;
  ets_loss_pass(&ledgers[which], (unsigned)port, &value, &discontinuity);
  return value;
}

#ifdef __cplusplus
}
#endif
