/* Stream table reference model for the unit testbench */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define KEY_WORDS 10
#define KEY_BITS 301
#define DATA_BITS 296
#define INDEX_BITS 10
#define WAYS 2
#define MAX_ENTRIES 8192

enum { ST_OK = 0, ST_DUPLICATE = 9, ST_NOT_FOUND = 10 };

struct entry {
    int valid;
    uint32_t key[KEY_WORDS];
    uint32_t id, offset, length, shift;
};

static struct entry table[MAX_ENTRIES];
static int used;
static uint32_t masks[WAYS][INDEX_BITS][KEY_WORDS];
static int masks_ready;

/* Masks from the xorshift sequence of each way */
static void make_masks(void)
{
    static const uint32_t seeds[WAYS] = {0x2545F491u, 0x9E3779B9u};
    for (int w = 0; w < WAYS; w++) {
        uint32_t s = seeds[w];
        for (int i = 0; i < INDEX_BITS; i++) {
            for (int j = 0; j < KEY_WORDS; j++) {
                s ^= s << 13;
                s ^= s >> 17;
                s ^= s << 5;
                masks[w][i][j] = s;
            }
            masks[w][i][KEY_WORDS - 1] &= (1u << (KEY_BITS - 32 * (KEY_WORDS - 1))) - 1;
        }
    }
    masks_ready = 1;
}

static unsigned hash_of(const uint32_t *key, int way)
{
    if (!masks_ready)
        make_masks();
    unsigned index = 0;
    for (int i = 0; i < INDEX_BITS; i++) {
        uint32_t acc = 0;
        for (int j = 0; j < KEY_WORDS; j++)
            acc ^= key[j] & masks[way][i][j];
        index |= (unsigned)__builtin_parity(acc) << i;
    }
    return index;
}

static int same_key(const uint32_t *a, const svBitVecVal *b)
{
    for (int j = 0; j < KEY_WORDS - 1; j++)
        if (a[j] != b[j])
            return 0;
    uint32_t top = (1u << (KEY_BITS - 32 * (KEY_WORDS - 1))) - 1;
    return (a[KEY_WORDS - 1] & top) == (b[KEY_WORDS - 1] & top);
}

static struct entry *find_key(const svBitVecVal *key)
{
    for (int i = 0; i < used; i++)
        if (table[i].valid && same_key(table[i].key, key))
            return &table[i];
    return NULL;
}

static struct entry *find_id(uint32_t id)
{
    for (int i = 0; i < used; i++)
        if (table[i].valid && table[i].id == id)
            return &table[i];
    return NULL;
}

void stream_model_reset(void)
{
    memset(table, 0, sizeof table);
    used = 0;
}

/* Outcome of an insert, applied when apply is set and the outcome is OK */
int stream_model_insert(const svBitVecVal *key, int id, int offset, int length, int shift,
                        int apply)
{
    if (find_key(key) || find_id((uint32_t)id))
        return ST_DUPLICATE;
    if (!apply)
        return ST_OK;
    struct entry *slot = NULL;
    for (int i = 0; i < used; i++)
        if (!table[i].valid) {
            slot = &table[i];
            break;
        }
    if (!slot) {
        if (used == MAX_ENTRIES)
            return -1;
        slot = &table[used++];
    }
    slot->valid = 1;
    for (int j = 0; j < KEY_WORDS; j++)
        slot->key[j] = key[j];
    slot->key[KEY_WORDS - 1] &= (1u << (KEY_BITS - 32 * (KEY_WORDS - 1))) - 1;
    slot->id = (uint32_t)id;
    slot->offset = (uint32_t)offset;
    slot->length = (uint32_t)length;
    slot->shift = (uint32_t)shift;
    return ST_OK;
}

int stream_model_delete(const svBitVecVal *key)
{
    struct entry *e = find_key(key);
    if (!e)
        return ST_NOT_FOUND;
    e->valid = 0;
    return ST_OK;
}

/* Lookup as a frame sees it: a key of kind none never hits */
int stream_model_lookup(const svBitVecVal *key, int frame, int *id, int *offset, int *length,
                        int *shift)
{
    int kind = (key[KEY_WORDS - 1] >> 11) & 3;
    struct entry *e = find_key(key);
    *id = *offset = *length = *shift = 0;
    if (!e || (frame && kind == 0))
        return 0;
    *id = (int)e->id;
    *offset = (int)e->offset;
    *length = (int)e->length;
    *shift = (int)e->shift;
    return 1;
}

int stream_model_read_id(int id, svBitVecVal *key, int *offset, int *length, int *shift)
{
    struct entry *e = find_id((uint32_t)id);
    if (!e)
        return 0;
    for (int j = 0; j < KEY_WORDS; j++)
        key[j] = e->key[j];
    *offset = (int)e->offset;
    *length = (int)e->length;
    *shift = (int)e->shift;
    return 1;
}

int stream_model_count(void)
{
    int n = 0;
    for (int i = 0; i < used; i++)
        n += table[i].valid;
    return n;
}

int stream_model_hash(const svBitVecVal *key, int way)
{
    return (int)hash_of(key, way);
}

/* Flip data bits among the free positions so that the key lands in the
   chosen buckets. ways is 1 for way 0 only, 2 for way 1 only, 3 for both.
   The hash is linear, so this is a small system over GF(2). */
int stream_model_fit(const svBitVecVal *original, svBitVecVal *key, int ways, int index0,
                     int index1, int low, int high, int seed)
{
    enum { CANDIDATES = 64 };
    int rows = 0;
    int positions[CANDIDATES];
    uint32_t basis[2 * INDEX_BITS];
    uint64_t combo[2 * INDEX_BITS];
    int count = 0;
    uint32_t unit[KEY_WORDS];
    unsigned state = (unsigned)seed * 2654435761u + 1u;

    for (int j = 0; j < KEY_WORDS; j++)
        key[j] = original[j];
    key[KEY_WORDS - 1] &= (1u << (KEY_BITS - 32 * (KEY_WORDS - 1))) - 1;

    for (int c = 0; c < CANDIDATES; c++) {
        state = state * 1103515245u + 12345u;
        positions[c] = low + (int)((state >> 8) % (unsigned)(high - low + 1));
    }
    for (int c = 0; c < CANDIDATES && count < 2 * INDEX_BITS; c++) {
        memset(unit, 0, sizeof unit);
        unit[positions[c] / 32] = 1u << (positions[c] % 32);
        uint32_t v = 0;
        if (ways & 1)
            v |= hash_of(unit, 0);
        if (ways & 2)
            v |= hash_of(unit, 1) << ((ways & 1) ? INDEX_BITS : 0);
        uint64_t m = 1ull << c;
        for (int b = 0; b < count; b++) {
            uint32_t pivot = basis[b] & (~basis[b] + 1);
            if (v & pivot) {
                v ^= basis[b];
                m ^= combo[b];
            }
        }
        if (v) {
            basis[count] = v;
            combo[count] = m;
            count++;
        }
    }
    rows = ((ways & 1) ? INDEX_BITS : 0) + ((ways & 2) ? INDEX_BITS : 0);
    uint32_t now = 0, want = 0;
    if (ways & 1) {
        now |= hash_of(key, 0);
        want |= (uint32_t)index0;
    }
    if (ways & 2) {
        int at = (ways & 1) ? INDEX_BITS : 0;
        now |= hash_of(key, 1) << at;
        want |= (uint32_t)index1 << at;
    }
    uint32_t delta = now ^ want;
    uint64_t flips = 0;
    for (int b = 0; b < count; b++) {
        uint32_t pivot = basis[b] & (~basis[b] + 1);
        if (delta & pivot) {
            delta ^= basis[b];
            flips ^= combo[b];
        }
    }
    if (delta || rows == 0)
        return 0;
    for (int c = 0; c < CANDIDATES; c++)
        if (flips >> c & 1)
            key[positions[c] / 32] ^= 1u << (positions[c] % 32);
    return 1;
}

/* Stream window verdict of a scheduled hit frame */
void stream_model_verdict(long long remainder, int cycle, int offset, int length, int shift,
                          int *early, int *late, int *bin)
{
    int64_t c = (uint32_t)cycle;
    int64_t span = 256 * c;
    int64_t base = 256 * (int64_t)((uint32_t)offset % (uint32_t)c);
    int64_t d = ((remainder - base) % span + span) % span;
    int64_t s;
    *early = *late = 0;
    if ((int64_t)(uint32_t)length >= c || d < 256 * (int64_t)(uint32_t)length) {
        s = d;
    } else if (2 * d < 256 * (c + (int64_t)(uint32_t)length)) {
        *late = 1;
        s = d;
    } else {
        *early = 1;
        s = d - span;
    }
    int64_t width = (int64_t)256 << shift;
    int64_t q = s >= 0 ? s / width : -((-s + width - 1) / width);
    int64_t b = 16 + q;
    *bin = (int)(b < 0 ? 0 : b > 31 ? 31 : b);
}

#ifdef __cplusplus
}
#endif
