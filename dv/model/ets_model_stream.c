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

// Take both ports as one 4-byte field, so a frame that ends before the
// destination port is whole has both ports zero
static void put_ports(ets_stream_key *key, const uint8_t *frame, uint32_t length, uint32_t l4) {
  if (!within(length, l4, 4)) return;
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

// Hash: bit i of a way's bucket is the parity of the 301-bit key {kind, port, data} under mask M(way, i)

static uint32_t hash_masks[ETS_STREAM_WAYS][10][10];
static int hash_masks_ready;

static void make_masks(void) {
  for (unsigned way = 0; way < ETS_STREAM_WAYS; way++) {
    uint32_t state = way ? 0x9E3779B9u : 0x2545F491u;
    for (unsigned i = 0; i < 10; i++)
      for (unsigned j = 0; j < 10; j++) {
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        hash_masks[way][i][j] = state;
      }
  }
  hash_masks_ready = 1;
}

static int mask_bit(unsigned way, unsigned index, unsigned bit) {
  return (int)((hash_masks[way][index][bit >> 5] >> (bit & 31u)) & 1u);
}

static int hashed_bit(const ets_stream_key *key, unsigned bit) {
  if (bit < ETS_KEY_DATA_BITS) return (int)((key->data[bit >> 3] >> (bit & 7u)) & 1u);
  if (bit < ETS_KEY_DATA_BITS + 3u) return (int)((key->port >> (bit - ETS_KEY_DATA_BITS)) & 1u);
  return (int)((key->kind >> (bit - ETS_KEY_DATA_BITS - 3u)) & 1u);
}

unsigned ets_stream_bucket(const ets_stream_key *key, unsigned way) {
  if (!hash_masks_ready) make_masks();
  unsigned bucket = 0;
  for (unsigned i = 0; i < 10; i++) {
    int parity = 0;
    for (unsigned bit = 0; bit < ETS_STREAM_HASH_BITS; bit++) parity ^= mask_bit(way, i, bit) & hashed_bit(key, bit);
    bucket |= (unsigned)parity << i;
  }
  return bucket;
}

// Solve the 20 bucket bits for the 48 MAC bits (data bits 62:15) over GF(2)
int ets_stream_solve_l2(ets_stream_key *key, unsigned bucket0, unsigned bucket1, uint64_t seed) {
  if (!hash_masks_ready) make_masks();
  ets_key_set_bits(key, 15, 48, 0);
  uint64_t rows[20];
  int rhs[20];
  for (unsigned equation = 0; equation < 20; equation++) {
    unsigned way = equation / 10;
    unsigned index = equation % 10;
    uint64_t row = 0;
    for (unsigned bit = 0; bit < 48; bit++) row |= (uint64_t)mask_bit(way, index, 15 + bit) << bit;
    rows[equation] = row;
    int constant = (int)((ets_stream_bucket(key, way) >> index) & 1u);
    rhs[equation] = (int)(((way ? bucket1 : bucket0) >> index) & 1u) ^ constant;
  }

  // Reduce to row echelon form with one pivot column per row
  int pivot_of[20];
  unsigned rank = 0;
  for (unsigned column = 0; column < 48 && rank < 20; column++) {
    unsigned found = rank;
    while (found < 20 && !((rows[found] >> column) & 1u)) found++;
    if (found == 20) continue;
    uint64_t row = rows[found];
    int value = rhs[found];
    rows[found] = rows[rank];
    rhs[found] = rhs[rank];
    rows[rank] = row;
    rhs[rank] = value;
    for (unsigned other = 0; other < 20; other++)
      if (other != rank && ((rows[other] >> column) & 1u)) {
        rows[other] ^= row;
        rhs[other] ^= value;
      }
    pivot_of[rank++] = (int)column;
  }
  for (unsigned equation = rank; equation < 20; equation++)
    if (rhs[equation]) return -1;

  // Draw the free bits from the seed, then set each pivot bit
  uint64_t pivots = 0;
  for (unsigned r = 0; r < rank; r++) pivots |= (uint64_t)1 << pivot_of[r];
  uint64_t mac = (seed * 0x9E3779B97F4A7C15ull ^ (seed >> 7)) & ~pivots & 0xFFFFFFFFFFFFull;
  for (unsigned r = 0; r < rank; r++) {
    uint64_t others = rows[r] & ~((uint64_t)1 << pivot_of[r]) & mac;
    int parity = rhs[r];
    while (others) {
      parity ^= 1;
      others &= others - 1;
    }
    if (parity) mac |= (uint64_t)1 << pivot_of[r];
  }
  ets_key_set_bits(key, 15, 48, mac);
  return ets_stream_bucket(key, 0) == bucket0 && ets_stream_bucket(key, 1) == bucket1 ? 0 : -1;
}

// Table by key, with the placement of the two ways

void ets_stream_reset(ets_stream_table *table) { memset(table, 0, sizeof(*table)); }

static int32_t *slot_at(ets_stream_table *table, unsigned way, unsigned bucket, unsigned position) {
  return &table->slots[way][bucket][position];
}

// Take the lowest free slot of the eight, or move the first occupant that has
// room in its other way's bucket and take its slot
static int place(ets_stream_table *table, unsigned index) {
  ets_stream_entry *entry = &table->entries[index];
  for (unsigned way = 0; way < ETS_STREAM_WAYS; way++) entry->bucket[way] = ets_stream_bucket(&entry->key, way);
  for (unsigned slot = 0; slot < ETS_STREAM_WAYS * ETS_STREAM_BUCKET_SLOTS; slot++) {
    unsigned way = slot / ETS_STREAM_BUCKET_SLOTS;
    int32_t *cell = slot_at(table, way, entry->bucket[way], slot % ETS_STREAM_BUCKET_SLOTS);
    if (*cell == 0) {
      *cell = (int32_t)index + 1;
      entry->way = way;
      return 0;
    }
  }
  for (unsigned slot = 0; slot < ETS_STREAM_WAYS * ETS_STREAM_BUCKET_SLOTS; slot++) {
    unsigned way = slot / ETS_STREAM_BUCKET_SLOTS;
    int32_t *cell = slot_at(table, way, entry->bucket[way], slot % ETS_STREAM_BUCKET_SLOTS);
    ets_stream_entry *occupant = &table->entries[*cell - 1];
    unsigned other = 1u - way;
    for (unsigned position = 0; position < ETS_STREAM_BUCKET_SLOTS; position++) {
      int32_t *target = slot_at(table, other, occupant->bucket[other], position);
      if (*target != 0) continue;
      *target = *cell;
      occupant->way = other;
      *cell = (int32_t)index + 1;
      entry->way = way;
      table->moves++;
      return 0;
    }
  }
  return -1;
}

static void unplace(ets_stream_table *table, unsigned index) {
  ets_stream_entry *entry = &table->entries[index];
  for (unsigned position = 0; position < ETS_STREAM_BUCKET_SLOTS; position++) {
    int32_t *cell = slot_at(table, entry->way, entry->bucket[entry->way], position);
    if (*cell == (int32_t)index + 1) *cell = 0;
  }
}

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
    entry = &table->entries[table->used];
    memset(entry, 0, sizeof(*entry));
    entry->key = *key;
    if (place(table, table->used) != 0) return ETS_STATUS_TABLE_FULL;
    entry->used = 1;
    table->used++;
  } else if (place(table, (unsigned)(entry - table->entries)) != 0) {
    return ETS_STATUS_TABLE_FULL;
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
  unplace(table, (unsigned)(entry - table->entries));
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

void ets_dpi_stream_frame_clear(void) { frame_length = 0; }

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

// Give the last key and the frame in hand a destination MAC in the given
// buckets, with the frame's FCS made good again
int ets_dpi_stream_solve(int bucket0, int bucket1, int seed) {
  if (last_key.kind != ETS_KEY_L2 || frame_length < 64) return -1;
  if (ets_stream_solve_l2(&last_key, (unsigned)bucket0, (unsigned)bucket1, (uint64_t)(unsigned)seed) != 0) return -1;
  for (unsigned i = 0; i < 6; i++) frame_bytes[i] = (uint8_t)ets_key_get_bits(&last_key, 55u - 8u * i, 8);
  uint32_t fcs = ets_crc32(frame_bytes, frame_length - 4u);
  for (unsigned i = 0; i < 4; i++) frame_bytes[frame_length - 4u + i] = (uint8_t)(fcs >> (8u * i));
  return 0;
}

int ets_dpi_frame_byte_at(int index) {
  return index >= 0 && (uint32_t)index < frame_length ? frame_bytes[index] : -1;
}

// Make an L2 key directly, for fills that need no frames
void ets_dpi_stream_l2_key(int port, unsigned long long mac, int vid, int pcp) {
  memset(&last_key, 0, sizeof(last_key));
  last_key.kind = ETS_KEY_L2;
  last_key.port = (unsigned)port & 7u;
  ets_key_set_bits(&last_key, 15, 48, mac & 0xFFFFFFFFFFFFull);
  ets_key_set_bits(&last_key, 3, 12, (unsigned)vid & 0xfffu);
  ets_key_set_bits(&last_key, 0, 3, (unsigned)pcp & 7u);
}

int ets_dpi_stream_bucket(int way) { return (int)ets_stream_bucket(&last_key, (unsigned)way & 1u); }

int ets_dpi_stream_moves(void) { return (int)stream_table.moves; }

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
