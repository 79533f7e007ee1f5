// Statistics model

#include "ets_model_stats.h"

#include <string.h>

#include "ets_model.h"

// Stream verdict of a first-bit remainder: outside the window, early when nearer its start
ets_stream_verdict ets_stats_verdict(uint64_t remainder, uint32_t cycle_ns, uint32_t offset_ns, uint32_t length_ns) {
  uint64_t cycle = (uint64_t)cycle_ns << 8;
  uint64_t offset = ((uint64_t)offset_ns << 8) % cycle;
  uint64_t length = (uint64_t)length_ns << 8;
  uint64_t into = (remainder + cycle - offset) % cycle;
  if (into < length) return ETS_STREAM_IN;
  return into - length < cycle - into ? ETS_STREAM_LATE : ETS_STREAM_EARLY;
}

// Bin of the signed arrival offset from the window start
unsigned ets_stats_bin(uint64_t remainder, uint32_t cycle_ns, uint32_t offset_ns, unsigned shift,
                       ets_stream_verdict verdict) {
  int64_t cycle = (int64_t)cycle_ns << 8;
  int64_t offset = (int64_t)(((uint64_t)offset_ns << 8) % (uint64_t)cycle);
  int64_t d = ((int64_t)remainder - offset) % cycle;
  if (d < 0) d += cycle;
  int64_t s = verdict == ETS_STREAM_EARLY ? d - cycle : d;
  int64_t width = (int64_t)1 << (8 + shift);

  // Floor towards minus infinity
  int64_t step = s >= 0 ? s / width : -((-s + width - 1) / width);
  int64_t bin = 16 + step;
  if (bin < 0) bin = 0;
  if (bin > 31) bin = 31;
  return (unsigned)bin;
}

void ets_stats_reset(ets_stats_model *model, unsigned streams) {
  memset(model, 0, sizeof(*model));
  model->streams = streams > ETS_STATS_STREAMS_MAX ? ETS_STATS_STREAMS_MAX : streams;
}

// Log an update; the log restarts after every whole snapshot, which becomes its base
static void log_update(ets_stats_model *model, ets_stats_update_kind kind, unsigned port, unsigned counter,
                       uint64_t count, const ets_stats_frame *frame) {
  if (model->logged >= ETS_STATS_LOG) return;
  ets_stats_update *update = &model->log[model->logged++];
  memset(update, 0, sizeof(*update));
  update->kind = kind;
  update->port = port & 7u;
  update->counter = counter;
  update->count = count;
  if (frame) update->frame = *frame;
  if (kind == ETS_STATS_UPDATE_FRAME) model->port_updates[port & 7u]++;
}

// The stream kinds come from the verdict here, whatever the frame's kinds say
static void count_frame(ets_stats_tables *tables, unsigned streams, const ets_stats_frame *frame) {
  uint64_t *port = tables->port[frame->port & 7u];
  uint64_t *tclass = tables->tclass[8u * (frame->port & 7u) + (frame->tclass & 7u)];
  int has_verdict = frame->stream_hit && frame->scheduled && frame->cycle_ns != 0;
  ets_stream_verdict verdict = ETS_STREAM_NONE;
  uint32_t kinds = frame->kinds & ~(ETS_KIND_STREAM_EARLY | ETS_KIND_STREAM_LATE);
  if (has_verdict)
    verdict = ets_stats_verdict(frame->remainder, frame->cycle_ns, frame->window_offset_ns, frame->window_length_ns);
  if (verdict == ETS_STREAM_EARLY) kinds |= ETS_KIND_STREAM_EARLY;
  if (verdict == ETS_STREAM_LATE) kinds |= ETS_KIND_STREAM_LATE;

  port[ETS_PC_FRAMES]++;
  port[ETS_PC_BYTES] += frame->length;
  for (unsigned bit = 0; bit < 5; bit++)
    if ((frame->errors >> bit) & 1u) port[ETS_PC_ERR_CRC + bit]++;
  for (unsigned bit = 0; bit < 7; bit++)
    if (bit != 5 && ((kinds >> bit) & 1u)) port[ETS_PC_VIOL_GATE + bit]++;
  tclass[0]++;
  tclass[1] += frame->length;
  if (kinds & ETS_KIND_GATE_CLOSED) tclass[2]++;
  if (kinds & ETS_KIND_GUARD) tclass[3]++;

  // Only a scheduled frame with a stream hit has a stream verdict
  if (!has_verdict || frame->stream_id >= streams) return;
  uint64_t *stream = tables->stream[frame->stream_id];
  stream[0]++;
  stream[1] += frame->length;
  stream[1 + verdict]++;
  unsigned bin = ets_stats_bin(frame->remainder, frame->cycle_ns, frame->window_offset_ns, frame->bin_shift, verdict);
  uint32_t *slot = &tables->hist[frame->stream_id][bin];
  if (*slot != UINT32_MAX) (*slot)++;
}

static void apply_update(ets_stats_tables *tables, unsigned streams, const ets_stats_update *update) {
  switch (update->kind) {
    case ETS_STATS_UPDATE_FRAME:
      count_frame(tables, streams, &update->frame);
      break;
    case ETS_STATS_UPDATE_DROP:
    case ETS_STATS_UPDATE_UNTRACKED:
      tables->port[update->port][update->counter] += update->count;
      break;
    case ETS_STATS_UPDATE_TIMEOUT:
      tables->port[update->port][ETS_PC_VIOL_XTAP_TIMEOUT]++;
      break;
  }
}

void ets_stats_count(ets_stats_model *model, const ets_stats_frame *frame) {
  count_frame(&model->live, model->streams, frame);
  log_update(model, ETS_STATS_UPDATE_FRAME, frame->port, 0, 0, frame);
}

void ets_stats_drop(ets_stats_model *model, unsigned port, unsigned counter, uint64_t count) {
  if (counter < ETS_PC_DROP_SFD || counter > ETS_PC_DROP_RESET) return;
  model->live.port[port & 7u][counter] += count;
  log_update(model, ETS_STATS_UPDATE_DROP, port, counter, count, 0);
}

void ets_stats_xtap_timeout(ets_stats_model *model, unsigned port) {
  model->live.port[port & 7u][ETS_PC_VIOL_XTAP_TIMEOUT]++;
  log_update(model, ETS_STATS_UPDATE_TIMEOUT, port, ETS_PC_VIOL_XTAP_TIMEOUT, 1, 0);
}

// An untracked frame is still captured, so it is no drop and stays out of the loss identity
void ets_stats_xtap_untracked(ets_stats_model *model, unsigned port, uint64_t count) {
  model->live.port[port & 7u][ETS_PC_XTAP_UNTRACKED] += count;
  log_update(model, ETS_STATS_UPDATE_UNTRACKED, port, ETS_PC_XTAP_UNTRACKED, count, 0);
}

// A snapshot between updates takes everything counted so far
void ets_stats_snapshot(ets_stats_model *model) {
  model->snap = model->live;
  model->base = model->live;
  model->logged = 0;
  memset(model->port_updates, 0, sizeof(model->port_updates));
}

// A snapshot under load takes the first frames[p] frames of each port and
// every other update of that port logged before the last of them. The cut
// becomes the base of the next snapshot. Returns -1 when a port has fewer
// frames logged than asked for
int ets_stats_snapshot_cut(ets_stats_model *model, const uint32_t frames[8]) {
  uint32_t taken[8] = {0};
  int in_cut[8];
  for (unsigned p = 0; p < 8; p++) {
    if (frames[p] > model->port_updates[p]) return -1;
    in_cut[p] = frames[p] > 0;
  }
  model->snap = model->base;
  uint32_t kept = 0;
  for (uint32_t i = 0; i < model->logged; i++) {
    ets_stats_update *update = &model->log[i];
    unsigned p = update->port;
    int frame = update->kind == ETS_STATS_UPDATE_FRAME;
    if (frame && taken[p] < frames[p]) {
      taken[p]++;
      apply_update(&model->snap, model->streams, update);
      continue;
    }
    if (!frame && in_cut[p] && taken[p] < frames[p]) {
      apply_update(&model->snap, model->streams, update);
      continue;
    }
    model->log[kept++] = *update;
  }
  model->base = model->snap;
  model->logged = kept;
  for (unsigned p = 0; p < 8; p++) model->port_updates[p] -= frames[p];
  return 0;
}

uint32_t ets_stats_frames_logged(const ets_stats_model *model, unsigned port) {
  return model->port_updates[port & 7u];
}

int ets_stats_kinds(uint64_t remainder, uint32_t cycle_ns, uint32_t offset_ns, uint32_t length_ns) {
  ets_stream_verdict verdict = ets_stats_verdict(remainder, cycle_ns, offset_ns, length_ns);
  return verdict == ETS_STREAM_EARLY ? ETS_KIND_STREAM_EARLY : verdict == ETS_STREAM_LATE ? ETS_KIND_STREAM_LATE : 0;
}

uint64_t ets_stats_read(const ets_stats_model *model, unsigned table, unsigned index, unsigned counter) {
  switch (table) {
    case ETS_STATS_PORT:
      return index < 8 && counter < ETS_STATS_PORT_COUNTERS ? model->snap.port[index][counter] : 0;
    case ETS_STATS_CLASS:
      return index < 64 && counter < ETS_STATS_CLASS_COUNTERS ? model->snap.tclass[index][counter] : 0;
    case ETS_STATS_STREAM:
      return index < model->streams && counter < ETS_STATS_STREAM_COUNTERS ? model->snap.stream[index][counter] : 0;
    case ETS_STATS_HIST:
      return index < model->streams && counter < ETS_STATS_BINS ? model->snap.hist[index][counter] : 0;
  }
  return 0;
}

// Testbench calls

#ifdef __cplusplus
extern "C" {
#endif

static ets_stats_model stats_model;

void ets_dpi_stats_reset(int streams) { ets_stats_reset(&stats_model, (unsigned)streams); }

void ets_dpi_stats_frame(int port, int tclass, int length, unsigned errors, unsigned kinds, int stream_hit,
                         int stream_id, int scheduled, unsigned long long remainder, unsigned cycle_ns,
                         unsigned window_offset_ns, unsigned window_length_ns, int bin_shift) {
  ets_stats_frame frame = {(unsigned)port,
                           (unsigned)tclass,
                           (uint32_t)length,
                           errors,
                           kinds,
                           stream_hit,
                           (unsigned)stream_id,
                           scheduled,
                           remainder,
                           cycle_ns,
                           window_offset_ns,
                           window_length_ns,
                           (unsigned)bin_shift};
  ets_stats_count(&stats_model, &frame);
}

void ets_dpi_stats_drop(int port, int counter, unsigned long long count) {
  ets_stats_drop(&stats_model, (unsigned)port, (unsigned)counter, count);
}

void ets_dpi_stats_xtap_timeout(int port) { ets_stats_xtap_timeout(&stats_model, (unsigned)port); }

void ets_dpi_stats_xtap_untracked(int port, unsigned long long count) {
  ets_stats_xtap_untracked(&stats_model, (unsigned)port, count);
}

void ets_dpi_stats_snapshot(void) { ets_stats_snapshot(&stats_model); }

// Snapshot under load: set each port's frame count in the cut, then take it
static uint32_t cut_frames[8];

void ets_dpi_stats_cut_frames(int port, unsigned frames) { cut_frames[port & 7] = frames; }

int ets_dpi_stats_snapshot_cut(void) { return ets_stats_snapshot_cut(&stats_model, cut_frames); }

unsigned ets_dpi_stats_frames_logged(int port) { return ets_stats_frames_logged(&stats_model, (unsigned)port); }

int ets_dpi_stats_stream_kinds(unsigned long long remainder, unsigned cycle_ns, unsigned offset_ns,
                               unsigned length_ns) {
  return ets_stats_kinds(remainder, cycle_ns, offset_ns, length_ns);
}

// Bin of one frame, for a test's report
int ets_dpi_stats_bin(unsigned long long remainder, unsigned cycle_ns, unsigned offset_ns, unsigned length_ns,
                      int shift) {
  ets_stream_verdict verdict = ets_stats_verdict(remainder, cycle_ns, offset_ns, length_ns);
  return (int)ets_stats_bin(remainder, cycle_ns, offset_ns, (unsigned)shift, verdict);
}

unsigned long long ets_dpi_stats_read(int table, int index, int counter) {
  return ets_stats_read(&stats_model, (unsigned)table, (unsigned)index, (unsigned)counter);
}

#ifdef __cplusplus
}
#endif
