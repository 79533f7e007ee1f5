// Stream table reference model

#ifndef ETS_MODEL_STREAM_H
#define ETS_MODEL_STREAM_H

#include <stdint.h>

#include "ets_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ETS_KEY_NONE 0u
#define ETS_KEY_L2 1u
#define ETS_KEY_IPV4 2u
#define ETS_KEY_IPV6 3u

#define ETS_KEY_DATA_BITS 296u
#define ETS_KEY_DATA_BYTES 37u
#define ETS_KEY_WORDS 10u
#define ETS_STREAM_CAPACITY 8192u
#define ETS_STREAM_WAYS 2u
#define ETS_STREAM_BUCKETS 1024u
#define ETS_STREAM_BUCKET_SLOTS 4u
#define ETS_STREAM_HASH_BITS 301u
#define ETS_STREAM_ID_MAX 4095u
#define ETS_FRAME_MAX 16384u

#define ETS_STATUS_OK 0
#define ETS_STATUS_TABLE_FULL 8
#define ETS_STATUS_DUPLICATE 9
#define ETS_STATUS_NOT_FOUND 10

// Stream key: receive port, kind and 296 bits of data, bit i in data[i / 8]
typedef struct {
  unsigned kind;
  unsigned port;
  uint8_t data[ETS_KEY_DATA_BYTES];
} ets_stream_key;

// Parser view of one frame
typedef struct {
  unsigned tags;
  unsigned pcp;
  unsigned vid;
  unsigned ethertype;
  uint32_t signature;
  uint32_t sig_length;
  ets_stream_key key;
} ets_frame_info;

void ets_key_set_bits(ets_stream_key *key, unsigned lsb, unsigned width, uint64_t value);
uint64_t ets_key_get_bits(const ets_stream_key *key, unsigned lsb, unsigned width);
uint32_t ets_key_word(const ets_stream_key *key, unsigned index);
int ets_key_equal(const ets_stream_key *a, const ets_stream_key *b);

// Parse a frame from its destination address to its FCS
void ets_frame_parse(const uint8_t *frame, uint32_t length, unsigned port, int ip_mode, unsigned default_pcp,
                     ets_frame_info *info);

// Stream kinds of a first-bit remainder R (1/256 ns) against a window in ns
uint32_t ets_stream_kinds(uint64_t remainder, uint32_t cycle_ns, uint32_t offset_ns, uint32_t length_ns);

// One table entry with the window in which its last change took effect. A
// frame that ends before change_lo sees the entry as before, one that starts
// after change_hi sees it as now, and any other frame may see either
typedef struct {
  int used;
  ets_stream_key key;
  int present;
  uint32_t id;
  uint32_t offset_ns;
  uint32_t length_ns;
  uint32_t shift;
  int was_present;
  uint32_t was_id;
  uint32_t was_offset_ns;
  uint32_t was_length_ns;
  ets_u128 change_lo;
  ets_u128 change_hi;
  uint32_t serial;
  unsigned bucket[ETS_STREAM_WAYS];
  unsigned way;
} ets_stream_entry;

// Entries by key, and where each present one sits in the two ways as the
// table's placement rule puts it (entry index + 1, 0 for a free slot)
typedef struct {
  ets_stream_entry entries[ETS_STREAM_CAPACITY];
  unsigned used;
  unsigned present;
  uint32_t changes;
  unsigned moves;
  int32_t slots[ETS_STREAM_WAYS][ETS_STREAM_BUCKETS][ETS_STREAM_BUCKET_SLOTS];
} ets_stream_table;

// Result of a lookup: certain, or either of two outcomes
typedef struct {
  int hit;
  uint32_t id;
  uint32_t offset_ns;
  uint32_t length_ns;
  int either;
  int other_hit;
  uint32_t other_id;
  uint32_t other_offset_ns;
  uint32_t other_length_ns;
  uint32_t serial;
} ets_stream_match;

// Bucket of a key in one way, from the seeded parity hash
unsigned ets_stream_bucket(const ets_stream_key *key, unsigned way);

// Choose a key's destination MAC so that it falls in the given buckets
int ets_stream_solve_l2(ets_stream_key *key, unsigned bucket0, unsigned bucket1, uint64_t seed);

void ets_stream_reset(ets_stream_table *table);
int ets_stream_insert(ets_stream_table *table, const ets_stream_key *key, uint32_t id, uint32_t offset_ns,
                      uint32_t length_ns, uint32_t shift, ets_u128 change_lo, ets_u128 change_hi);
int ets_stream_delete(ets_stream_table *table, const ets_stream_key *key, ets_u128 change_lo, ets_u128 change_hi);
void ets_stream_lookup(const ets_stream_table *table, const ets_stream_key *key, ets_u128 first, ets_u128 last,
                       ets_stream_match *match);

// Frame bytes handed over by the testbench, shared with the cross-tap model
const uint8_t *ets_dpi_frame_data(uint32_t *length);

// Schedule and check settings of a port, kept by the testbench calls
const ets_schedule *ets_dpi_port_schedule(int port);
const ets_check_cfg *ets_dpi_port_check_cfg(int port);

#ifdef __cplusplus
}
#endif

#endif
