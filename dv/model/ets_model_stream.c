// Stream table reference model

#include "ets_model_stream.h"

#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

// Key bits

void ets_key_set_bits(ets_stream_key *key, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint8_t mask = (uint8_t)(1u << (bit & 7u));
    if ((value >> i) & 1u)
      key->data[bit >> 3] |= mask;
    else
      key->data[bit >> 3] &= (uint8_t)~mask;
  }
}

uint64_t ets_key_get_bits(const ets_stream_key *key, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((key->data[bit >> 3] >> (bit & 7u)) & 1u) value |= (uint64_t)1 << i;
  }
  return value;
}

uint32_t ets_key_word(const ets_stream_key *key, unsigned index) {
  unsigned lsb = 32u * index;
  if (lsb >= ETS_KEY_DATA_BITS) return 0;
  unsigned width = ETS_KEY_DATA_BITS - lsb < 32u ? ETS_KEY_DATA_BITS - lsb : 32u;
  return (uint32_t)ets_key_get_bits(key, lsb, width);
}

int ets_key_equal(const ets_stream_key *a, const ets_stream_key *b) {
  return a->kind == b->kind && a->port == b->port && memcmp(a->data, b->data, ETS_KEY_DATA_BYTES) == 0;
}

// Parser

static int within(uint32_t length, uint32_t first, uint32_t count) { return first + count <= length; }

static uint64_t big_endian(const uint8_t *frame, uint32_t length, uint32_t first, uint32_t count) {
  uint64_t value = 0;
  if (!within(length, first, count)) return 0;
  for (uint32_t i = 0; i < count; i++) value = (value << 8) | frame[first + i];
  return value;
}

static int is_tpid(unsigned value) { return value == 0x8100u || value == 0x88A8u || value == 0x9100u; }

// Place an address of count bytes with its first byte most significant
static void put_address(ets_stream_key *key, unsigned lsb, const uint8_t *frame, uint32_t length, uint32_t first,
                        uint32_t count) {
  if (!within(length, first, count)) return;
  for (uint32_t i = 0; i < count; i++) ets_key_set_bits(key, lsb + 8u * (count - 1u - i), 8, frame[first + i]);
}

static void put_ports(ets_stream_key *key, const uint8_t *frame, uint32_t length, uint32_t l4) {
  ets_key_set_bits(key, 16, 16, big_endian(frame, length, l4, 2));
  ets_key_set_bits(key, 0, 16, big_endian(frame, length, l4 + 2, 2));
}

void ets_frame_parse(const uint8_t *frame, uint32_t length, unsigned port, int ip_mode, unsigned default_pcp,
                     ets_frame_info *info) {
  memset(info, 0, sizeof(*info));
  info->key.port = port & 7u;

  // Count up to two tags, the outer one giving PCP and VID
  unsigned tags = 0;
  if (is_tpid((unsigned)big_endian(frame, length, 12, 2)) && within(length, 12, 4)) {
    tags = 1;
    if (is_tpid((unsigned)big_endian(frame, length, 16, 2)) && within(length, 16, 4)) tags = 2;
  }
  info->tags = tags;
  if (tags) {
    unsigned tci = (unsigned)big_endian(frame, length, 14, 2);
    info->pcp = tci >> 13;
    info->vid = tci & 0xfffu;
  } else {
    info->pcp = default_pcp & 7u;
    info->vid = 0;
  }
  uint32_t h = 14u + 4u * tags;
  info->ethertype = (unsigned)big_endian(frame, length, 12u + 4u * tags, 2);

  // Signature over the post-tag EtherType to the end of the payload
  uint32_t sig_first = 12u + 4u * tags;
  uint32_t sig_end = length >= 4u ? length - 4u : 0u;
  info->signature = sig_end > sig_first ? ets_crc32(frame + sig_first, sig_end - sig_first) : 0u;
  info->sig_length = length - 4u * tags;

  if (!ip_mode) {
    info->key.kind = ETS_KEY_L2;
    put_address(&info->key, 15, frame, length, 0, 6);
    ets_key_set_bits(&info->key, 3, 12, info->vid);
    ets_key_set_bits(&info->key, 0, 3, info->pcp);
    return;
  }

  // IPv4 with version 4 and IHL 5 to 15
  if (info->ethertype == 0x0800u && within(length, h, 1)) {
    unsigned version = frame[h] >> 4;
    unsigned ihl = frame[h] & 0xfu;
    if (version != 4u || ihl < 5u) return;
    info->key.kind = ETS_KEY_IPV4;
    unsigned protocol = (unsigned)big_endian(frame, length, h + 9, 1);
    ets_key_set_bits(&info->key, 32, 8, protocol);
    put_address(&info->key, 168, frame, length, h + 12, 4);
    put_address(&info->key, 40, frame, length, h + 16, 4);
    unsigned fragment = (unsigned)big_endian(frame, length, h + 6, 2);
    int whole = within(length, h + 6, 2) && (fragment & 0x3fffu) == 0;
    if (whole && (protocol == 6u || protocol == 17u)) put_ports(&info->key, frame, length, h + 4u * ihl);
    return;
  }

  // IPv6 without extension headers
  if (info->ethertype == 0x86DDu && within(length, h, 1)) {
    if ((frame[h] >> 4) != 6u) return;
    info->key.kind = ETS_KEY_IPV6;
    unsigned next = (unsigned)big_endian(frame, length, h + 6, 1);
    ets_key_set_bits(&info->key, 32, 8, next);
    put_address(&info->key, 168, frame, length, h + 8, 16);
    put_address(&info->key, 40, frame, length, h + 24, 16);
    if (next == 6u || next == 17u) put_ports(&info->key, frame, length, h + 40);
    return;
  }
}

// Stream window verdict

uint32_t ets_stream_kinds(uint64_t remainder, uint32_t cycle_ns, uint32_t offset_ns, uint32_t length_ns) {
  if (cycle_ns == 0 || length_ns >= cycle_ns) return 0;
  ets_u128 cycle = (ets_u128)cycle_ns << ETS_ELAPSED_FRAC_BITS;
  ets_u128 offset = ((ets_u128)offset_ns << ETS_ELAPSED_FRAC_BITS) % cycle;
  ets_u128 length = (ets_u128)length_ns << ETS_ELAPSED_FRAC_BITS;
  ets_u128 into = ((ets_u128)remainder + cycle - offset) % cycle;
  if (into < length) return 0;
  return 2 * into < cycle + length ? ETS_KIND_STREAM_LATE : ETS_KIND_STREAM_EARLY;
}

// Table by key

void ets_stream_reset(ets_stream_table *table) { memset(table, 0, sizeof(*table)); }

static ets_stream_entry *find_entry(ets_stream_table *table, const ets_stream_key *key) {
  for (unsigned i = 0; i < table->used; i++)
    if (ets_key_equal(&table->entries[i].key, key)) return &table->entries[i];
  return 0;
}

static void remember_before(ets_stream_table *table, ets_stream_entry *entry, ets_u128 change_lo,
                            ets_u128 change_hi) {
  entry->serial = ++table->changes;
  entry->was_present = entry->present;
  entry->was_id = entry->id;
  entry->was_offset_ns = entry->offset_ns;
  entry->was_length_ns = entry->length_ns;
  entry->change_lo = change_lo;
  entry->change_hi = change_hi;
}

int ets_stream_insert(ets_stream_table *table, const ets_stream_key *key, uint32_t id, uint32_t offset_ns,
                      uint32_t length_ns, uint32_t shift, ets_u128 change_lo, ets_u128 change_hi) {
  ets_stream_entry *entry = find_entry(table, key);
  if (entry && entry->present) return ETS_STATUS_DUPLICATE;
  for (unsigned i = 0; i < table->used; i++)
    if (table->entries[i].present && table->entries[i].id == (id & ETS_STREAM_ID_MAX)) return ETS_STATUS_DUPLICATE;
  if (!entry) {
    if (table->used >= ETS_STREAM_CAPACITY) return ETS_STATUS_TABLE_FULL;
    entry = &table->entries[table->used++];
    memset(entry, 0, sizeof(*entry));
    entry->used = 1;
    entry->key = *key;
  }
  remember_before(table, entry, change_lo, change_hi);
  entry->present = 1;
  entry->id = id & ETS_STREAM_ID_MAX;
  entry->offset_ns = offset_ns;
  entry->length_ns = length_ns;
  entry->shift = shift;
  table->present++;
  return ETS_STATUS_OK;
}

int ets_stream_delete(ets_stream_table *table, const ets_stream_key *key, ets_u128 change_lo, ets_u128 change_hi) {
  ets_stream_entry *entry = find_entry(table, key);
  if (!entry || !entry->present) return ETS_STATUS_NOT_FOUND;
  remember_before(table, entry, change_lo, change_hi);
  entry->present = 0;
  table->present--;
  return ETS_STATUS_OK;
}

void ets_stream_lookup(const ets_stream_table *table, const ets_stream_key *key, ets_u128 first, ets_u128 last,
                       ets_stream_match *match) {
  memset(match, 0, sizeof(*match));
  if (key->kind == ETS_KEY_NONE) return;
  const ets_stream_entry *entry = 0;
  for (unsigned i = 0; i < table->used && !entry; i++)
    if (ets_key_equal(&table->entries[i].key, key)) entry = &table->entries[i];
  if (!entry) return;

  // Take the outcome after the change, and the one before it where it is in doubt
  if (last < entry->change_lo) {
    match->hit = entry->was_present;
    match->id = entry->was_id;
    match->offset_ns = entry->was_offset_ns;
    match->length_ns = entry->was_length_ns;
    return;
  }
  match->hit = entry->present;
  match->id = entry->id;
  match->offset_ns = entry->offset_ns;
  match->length_ns = entry->length_ns;
  if (first <= entry->change_hi && entry->was_present != entry->present) {
    match->either = 1;
    match->other_hit = entry->was_present;
    match->other_id = entry->was_id;
    match->other_offset_ns = entry->was_offset_ns;
    match->other_length_ns = entry->was_length_ns;
    match->serial = entry->serial;
  }
}

// Testbench calls

static ets_stream_table stream_table;
static uint8_t frame_bytes[ETS_FRAME_MAX];
static uint32_t frame_length;
static int port_ip_mode[ETS_NUM_PORTS];
static unsigned port_default_pcp[ETS_NUM_PORTS];
static ets_stream_key last_key;

static uint32_t port_byte_time[ETS_NUM_PORTS];

// Widen each change window by the timestamp error of a locked port
static ets_u128 change_slack_units = (ets_u128)10 << ETS_FRAC_BITS;

const uint8_t *ets_dpi_frame_data(uint32_t *length) {
  *length = frame_length;
  return frame_bytes;
}

void ets_dpi_frame_clear(void) { frame_length = 0; }

void ets_dpi_frame_byte(int value) {
  if (frame_length < ETS_FRAME_MAX) frame_bytes[frame_length++] = (uint8_t)value;
}

void ets_dpi_stream_clear(void) {
  ets_stream_reset(&stream_table);
  memset(&last_key, 0, sizeof(last_key));
}

void ets_dpi_stream_port(int port, int ip_mode, int default_pcp, unsigned byte_time) {
  port_ip_mode[port & 7] = ip_mode != 0;
  port_default_pcp[port & 7] = (unsigned)default_pcp & 7u;
  port_byte_time[port & 7] = byte_time;
}

// Key of the frame in hand as the parser of a port builds it; returns its kind
int ets_dpi_stream_key(int port) {
  ets_frame_info info;
  ets_frame_parse(frame_bytes, frame_length, (unsigned)port & 7u, port_ip_mode[port & 7], port_default_pcp[port & 7],
                  &info);
  last_key = info.key;
  return (int)last_key.kind;
}

unsigned ets_dpi_stream_key_word(int index) { return ets_key_word(&last_key, (unsigned)index); }

static ets_u128 units_of(unsigned long long sec, unsigned ns) {
  ets_time t = {sec, ns, 0};
  return ets_time_to_units(t);
}

// Insert or delete the last key. The command was written at the first master
// time and had finished by the second, so a frame whose last byte came before
// the first sees the old table, one whose SFD came after the second the new one
int ets_dpi_stream_insert(int id, unsigned offset_ns, unsigned length_ns, int shift, unsigned long long from_sec,
                          unsigned from_ns, unsigned long long to_sec, unsigned to_ns) {
  ets_u128 from = units_of(from_sec, from_ns);
  ets_u128 to = units_of(to_sec, to_ns) + change_slack_units;
  from = from > change_slack_units ? from - change_slack_units : 0;
  return ets_stream_insert(&stream_table, &last_key, (uint32_t)id, offset_ns, length_ns, (uint32_t)shift, from, to);
}

int ets_dpi_stream_delete(unsigned long long from_sec, unsigned from_ns, unsigned long long to_sec, unsigned to_ns) {
  ets_u128 from = units_of(from_sec, from_ns);
  ets_u128 to = units_of(to_sec, to_ns) + change_slack_units;
  from = from > change_slack_units ? from - change_slack_units : 0;
  return ets_stream_delete(&stream_table, &last_key, from, to);
}

int ets_dpi_stream_count(void) { return (int)stream_table.present; }

// Stream fields of the frame in hand. Where the table changed around the
// frame's lookup, either outcome is given
int ets_dpi_stream_check(int port, unsigned long long sec, unsigned ns, unsigned frac, int length, int tclass,
                         int *hit, unsigned *id, unsigned *kinds, int *either, int *other_hit, unsigned *other_id,
                         unsigned *other_kinds, int *serial) {
  ets_frame_info info;
  ets_stream_match match;
  ets_time sfd = {sec, ns, frac};
  ets_frame_parse(frame_bytes, frame_length, (unsigned)port & 7u, port_ip_mode[port & 7], port_default_pcp[port & 7],
                  &info);
  ets_u128 first = ets_time_to_units(sfd);
  ets_u128 last = first + (ets_u128)(1u + (uint32_t)length) * port_byte_time[port & 7];
  ets_stream_lookup(&stream_table, &info.key, first, last, &match);

  // Take the first-bit remainder and the cycle of the bank the frame uses
  ets_frame_desc frame = {sfd, (uint32_t)length, (unsigned)tclass & 7u};
  ets_check_cfg cfg = *ets_dpi_port_check_cfg(port);
  const ets_schedule *sched = ets_dpi_port_schedule(port);
  ets_verdict verdict;
  cfg.stream_hit = 0;
  if (ets_check_frame(sched, &cfg, &frame, &verdict) != 0) return -1;
  uint32_t cycle = verdict.new_bank ? sched->next.cycle_ns : sched->oper.cycle_ns;

  *hit = match.hit;
  *id = match.hit ? match.id : 0;
  *kinds = match.hit && !verdict.unscheduled
               ? ets_stream_kinds(verdict.first.remainder, cycle, match.offset_ns, match.length_ns)
               : 0;
  *either = match.either;
  *serial = (int)match.serial;
  *other_hit = match.other_hit;
  *other_id = match.other_hit ? match.other_id : 0;
  *other_kinds = match.other_hit && !verdict.unscheduled
                     ? ets_stream_kinds(verdict.first.remainder, cycle, match.other_offset_ns,
                                        match.other_length_ns)
                     : 0;
  return 0;
}

#ifdef __cplusplus
}
#endif
