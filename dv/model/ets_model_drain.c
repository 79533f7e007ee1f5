// Crossing drain and reset accounting model

#include "ets_model_drain.h"

#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

uint32_t ets_drain_end_latency(uint32_t start_lane, uint32_t close_lane) {
  return start_lane > 0 && close_lane > start_lane ? ETS_DRAIN_END_LATENCY_SPLIT : ETS_DRAIN_END_LATENCY;
}

ets_drain_outcome ets_drain_at_reset(long long sfd_edge, long long close_edge, uint32_t start_lane,
                                     uint32_t close_lane, long long reset_edge) {
  if (sfd_edge < 0 || sfd_edge >= reset_edge) return ETS_DRAIN_NOT_RECEIVED;
  if (close_edge < 0) return ETS_DRAIN_CUT;
  return close_edge + (long long)ets_drain_end_latency(start_lane, close_lane) <= reset_edge ? ETS_DRAIN_COMPLETE
                                                                                              : ETS_DRAIN_CUT;
}

// Read a big-endian 16-bit field, zero past the frame's end
static uint32_t drain_field16(const uint8_t *bytes, uint32_t length, uint32_t offset) {
  return offset + 2u <= length ? ((uint32_t)bytes[offset] << 8) | bytes[offset + 1u] : 0u;
}

static int drain_is_tpid(uint32_t value) { return value == 0x8100u || value == 0x88A8u || value == 0x9100u; }

int ets_drain_key_late(const uint8_t *bytes, uint32_t length, uint32_t start_lane) {
  int tagged = drain_is_tpid(drain_field16(bytes, length, 12u));
  uint32_t ethertype = drain_field16(bytes, length, 12u);
  uint32_t head = length > 14u ? bytes[14] : 0x100u;
  int good_ip = (ethertype == 0x0800u && (head >> 4) == 4u && (head & 0x0Fu) >= 5u) ||
                (ethertype == 0x86DDu && (head >> 4) == 6u);

  // A frame without a class writes its token with its end
  if (length < (tagged ? 16u : 14u)) return 0;

  // Every field comes within realigned word 1 unless the frame is tagged or IP
  if (!tagged && !good_ip) return 0;

  // The key item would go with an end that comes with word 1 itself
  return length > 16u || (length == 16u && start_lane == 0u);
}

void ets_drain_stall_start(ets_drain_stall *stall, uint32_t snap) {
  memset(stall, 0, sizeof(*stall));
  stall->snap = snap < 64 ? 64 : (snap > 256 ? 256 : snap);
}

static uint32_t drain_held_records(const ets_drain_stall *stall) {
  uint32_t lines = 1 + (stall->snap + ETS_LINE_BYTES - 1) / ETS_LINE_BYTES;
  uint32_t held = ETS_DRAIN_BUFFER_LINES / lines;
  return held > ETS_DRAIN_QUEUE_SLOTS ? ETS_DRAIN_QUEUE_SLOTS : held;
}

int ets_drain_stall_frame(ets_drain_stall *stall, uint32_t length, int cut, int key_late, uint32_t provisional) {
  uint32_t reserve = (stall->snap + 7) / 8;
  uint32_t captured = length < stall->snap ? length : stall->snap;

  // The queue still has room: the frame and its key items leave the crossing
  if (stall->records < drain_held_records(stall) && stall->start_used == 0 && !cut) {
    stall->records++;
    return 2;
  }

  // Room in all three FIFOs: the frame waits in the crossing
  if (ETS_DRAIN_START_DEPTH - stall->start_used >= ETS_DRAIN_START_RESERVE && stall->end_used < ETS_DRAIN_END_DEPTH &&
      ETS_DRAIN_DATA_DEPTH - stall->data_used >= reserve) {
    // A cut frame keeps both reservations until the reset
    if (cut || key_late) {
      stall->start_used++;
      for (uint32_t i = 0; i < provisional && !cut; i++)
        if (ETS_DRAIN_START_DEPTH - stall->start_used >= 2u + ETS_DRAIN_START_RESERVE) stall->start_used++;
    }
    stall->start_used++;
    if (cut) {
      stall->cut++;
    } else {
      stall->end_used++;
      stall->data_used += (captured + 7) / 8;
      stall->queue_drops++;
    }
    return 1;
  }
  stall->sfd_drops++;
  return 0;
}

uint32_t ets_drain_stall_fits(const ets_drain_stall *stall, uint32_t length, int key_late) {
  ets_drain_stall copy = *stall;
  uint32_t fits = 0;
  if (copy.records < drain_held_records(&copy)) copy.records = drain_held_records(&copy);
  while (fits <= ETS_DRAIN_START_DEPTH && ets_drain_stall_frame(&copy, length, 0, key_late, 0) == 1) fits++;
  return fits;
}

void ets_drain_stall_cancel(ets_drain_stall *stall) { stall->sfd_drops++; }

uint32_t ets_drain_stall_carried(const ets_drain_stall *stall) {
  return stall->queue_drops + stall->cut + stall->sfd_drops;
}

void ets_drain_flush_start(ets_drain_flush *flush) { memset(flush, 0, sizeof(*flush)); }

void ets_drain_flush_piece(ets_drain_flush *flush, int start_written, int end_written, uint32_t end_drops) {
  if (start_written && !end_written) {
    flush->reset++;
    flush->carried++;
    flush->flagged = 1;
  } else if (end_written && !start_written) {
    flush->queue++;
    flush->carried += 1 + end_drops;
    flush->flagged = 1;
  }
}

void ets_drain_clear(ets_drain_port *port) { memset(port, 0, sizeof(*port)); }

void ets_drain_frame_received(ets_drain_port *port) { port->received++; }

void ets_drain_record(ets_drain_port *port, uint32_t drops, int discontinuity, uint32_t generation) {
  int expected = generation > port->generation_flagged;
  port->records++;
  port->drops += drops;
  port->flags += discontinuity != 0;
  port->flags_expected += expected;
  if ((discontinuity != 0) != expected) port->flag_wrong++;
  if (expected) port->generation_flagged = generation;
}

long long ets_drain_unaccounted(const ets_drain_port *port) {
  return (long long)port->received - (long long)port->records - (long long)port->drops;
}

// Model state for the testbench
static ets_drain_port drain_ports[ETS_NUM_PORTS];
static ets_drain_stall drain_stalls[ETS_NUM_PORTS];
static ets_drain_flush drain_flushes[ETS_NUM_PORTS];

void ets_dpi_drain_clear(int port) { ets_drain_clear(&drain_ports[port & 7]); }

int ets_dpi_drain_at_reset(long long sfd_edge, long long close_edge, int start_lane, int close_lane,
                           long long reset_edge) {
  return (int)ets_drain_at_reset(sfd_edge, close_edge, (uint32_t)start_lane, (uint32_t)close_lane, reset_edge);
}

void ets_dpi_drain_frame(int port) { ets_drain_frame_received(&drain_ports[port & 7]); }

void ets_dpi_drain_record(int port, unsigned drops, int discontinuity, int generation) {
  ets_drain_record(&drain_ports[port & 7], drops, discontinuity, (uint32_t)generation);
}

void ets_dpi_drain_counts(int port, long long *received, long long *records, long long *drops,
                          long long *flags_wrong) {
  const ets_drain_port *state = &drain_ports[port & 7];
  *received = (long long)state->received;
  *records = (long long)state->records;
  *drops = (long long)state->drops;
  *flags_wrong = (long long)state->flag_wrong;
}

void ets_dpi_drain_stall_start(int port, int snap) { ets_drain_stall_start(&drain_stalls[port & 7], (uint32_t)snap); }

int ets_dpi_drain_stall_frame(int port, int length, int cut, int key_late, int provisional) {
  return ets_drain_stall_frame(&drain_stalls[port & 7], (uint32_t)length, cut, key_late, (uint32_t)provisional);
}

int ets_dpi_drain_stall_fits(int port, int length, int key_late) {
  return (int)ets_drain_stall_fits(&drain_stalls[port & 7], (uint32_t)length, key_late);
}

void ets_dpi_drain_stall_cancel(int port) { ets_drain_stall_cancel(&drain_stalls[port & 7]); }

void ets_dpi_drain_stall_state(int port, int *records, int *queue_drops, int *cut, int *sfd_drops, int *carried) {
  const ets_drain_stall *stall = &drain_stalls[port & 7];
  *records = (int)stall->records;
  *queue_drops = (int)stall->queue_drops;
  *cut = (int)stall->cut;
  *sfd_drops = (int)stall->sfd_drops;
  *carried = (int)ets_drain_stall_carried(stall);
}

void ets_dpi_drain_flush_start(int port) { ets_drain_flush_start(&drain_flushes[port & 7]); }

void ets_dpi_drain_flush_piece(int port, int start_written, int end_written, int end_drops) {
  ets_drain_flush_piece(&drain_flushes[port & 7], start_written, end_written, (uint32_t)end_drops);
}

void ets_dpi_drain_flush_state(int port, int *reset, int *queue, int *carried, int *flagged) {
  const ets_drain_flush *flush = &drain_flushes[port & 7];
  *reset = (int)flush->reset;
  *queue = (int)flush->queue;
  *carried = (int)flush->carried;
  *flagged = flush->flagged;
}

#ifdef __cplusplus
}
#endif
