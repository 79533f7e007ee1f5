/* Gate engine reference model */

#include <stdint.h>
#include <string.h>

typedef unsigned __int128 u128;
typedef __int128 s128;

#define PAIRS 16
#define ENTRIES 256
#define CLASSES 8
#define NS_PER_SEC 1000000000ull

enum { WIN_OPEN = 0, WIN_CLOSED = 1, WIN_ALWAYS_OPEN = 2, WIN_NONE = 3 };

struct list {
    uint8_t gates[ENTRIES];
    uint32_t intervals[ENTRIES];
};

struct prepared {
    uint32_t cycle;
    int reach;
    uint32_t start[ENTRIES + 1];
    uint8_t gates[ENTRIES];
};

static struct list raw[PAIRS];
static struct prepared table[PAIRS];

#ifdef __cplusplus
extern "C" {
#endif

void gate_model_write(int pair, int index, int gates, uint32_t interval)
{
    raw[pair].gates[index] = (uint8_t)gates;
    raw[pair].intervals[index] = interval;
}

/* Clip the list at the cycle time; returns the reachable count */
int gate_model_prepare(int pair, int length, uint32_t cycle)
{
    struct prepared *t = &table[pair];
    uint64_t offset = 0;
    int i;

    t->cycle = cycle;
    t->reach = 0;
    for (i = 0; i < length && offset < cycle; i++) {
        t->start[i] = (uint32_t)offset;
        t->gates[i] = raw[pair].gates[i];
        offset += raw[pair].intervals[i];
        t->reach++;
    }
    t->start[t->reach] = cycle;
    return t->reach;
}

/* Gate value of a class at a time within the cycle */
static int segment_of(const struct prepared *t, uint32_t point)
{
    int e = 0;
    int i;

    for (i = 0; i < t->reach; i++)
        if (t->start[i] <= point)
            e = i;
    return e;
}

static int bit_of(const struct prepared *t, int entry, int cls)
{
    return (t->gates[entry] >> cls) & 1;
}

/* Window around a point, in ns relative to the point's cycle start */
void gate_model_lookup(int pair, int cls, uint32_t point, int *entry, int *gate, int *kind,
                       int32_t *open, int64_t *close)
{
    const struct prepared *t = &table[pair];
    int e = segment_of(t, point);
    int g = bit_of(t, e, cls);
    int whole = 1;
    int i;
    int64_t end = -1;
    int64_t begin = 0;

    for (i = 0; i < t->reach; i++)
        if (t->start[i + 1] > t->start[i] && bit_of(t, i, cls) != g)
            whole = 0;

    *entry = e;
    *gate = g;
    if (whole) {
        *kind = g ? WIN_ALWAYS_OPEN : WIN_CLOSED;
        *open = 0;
        *close = t->cycle;
        return;
    }
    *kind = g ? WIN_OPEN : WIN_CLOSED;

    /* Walk forward over positive-length segments, wrapping once */
    for (i = e + 1; i < 2 * t->reach && end < 0; i++) {
        int j = i % t->reach;
        int64_t base = (i >= t->reach) ? t->cycle : 0;
        if (t->start[j + 1] > t->start[j] && bit_of(t, j, cls) != g)
            end = base + t->start[j];
    }
    if (end < 0 || end > (int64_t)t->cycle + t->cycle)
        end = -1;
    /* A run reaching the cycle end is closed there unless it wraps */
    *close = end;

    /* Walk backward */
    begin = 0;
    for (i = e - 1; i > -t->reach; i--) {
        int j = (i + t->reach) % t->reach;
        int64_t base = (i < 0) ? -(int64_t)t->cycle : 0;
        if (t->start[j + 1] > t->start[j] && bit_of(t, j, cls) != g) {
            begin = base + t->start[j + 1];
            break;
        }
    }
    *open = (int32_t)begin;
}

/* Time in 2^-16 ns */
static u128 to_units(uint64_t sec, uint32_t ns, uint32_t frac)
{
    return ((u128)sec * NS_PER_SEC + ns) * 65536u + frac;
}

static void from_units(u128 units, uint64_t *sec, uint32_t *ns, uint32_t *frac)
{
    *frac = (uint32_t)(units % 65536u);
    units /= 65536u;
    *ns = (uint32_t)(units % NS_PER_SEC);
    *sec = (uint64_t)(units / NS_PER_SEC);
}

/* Cycle time in ns of numerator / denominator seconds, 0 when not whole */
uint32_t gate_model_cycle(uint32_t numerator, uint32_t denominator, int *whole)
{
    u128 scaled = (u128)numerator * NS_PER_SEC;
    *whole = denominator != 0 && scaled % denominator == 0;
    if (denominator == 0)
        return 0;
    scaled /= denominator;
    return scaled > 0xffffffffu ? 0xffffffffu : (uint32_t)scaled;
}

/* First old cycle boundary at or after the change time */
void gate_model_switch(int has_oper, uint64_t base_sec, uint32_t base_ns, uint32_t base_frac,
                       uint32_t cycle, uint64_t change_sec, uint32_t change_ns,
                       uint32_t change_frac, uint64_t *sec, uint32_t *ns, uint32_t *frac)
{
    u128 base = to_units(base_sec, base_ns, base_frac);
    u128 change = to_units(change_sec, change_ns, change_frac);
    u128 period = (u128)cycle * 65536u;
    u128 result = change;

    if (has_oper && change > base) {
        u128 phase = (change - base) % period;
        if (phase != 0)
            result = change + (period - phase);
    }
    from_units(result, sec, ns, frac);
}

/* Phase of a time in a schedule, in 1/256 ns; returns 0 before the base */
int gate_model_phase(uint64_t base_sec, uint32_t base_ns, uint32_t base_frac, uint32_t cycle,
                     uint64_t sec, uint32_t ns, uint32_t frac, uint64_t *remainder)
{
    u128 base = to_units(base_sec, base_ns, base_frac);
    u128 when = to_units(sec, ns, frac);
    u128 elapsed;

    if (when < base)
        return 0;
    elapsed = (when - base) / 256u;
    *remainder = (uint64_t)(elapsed % ((u128)cycle * 256u));
    return 1;
}

#ifdef __cplusplus
}
#endif
