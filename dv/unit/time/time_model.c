/* Exact time reference for the time unit testbenches */
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;
typedef __int128 s128;

#define NS_PER_SEC ((u128)1000000000u)
#define FRAC_ONE ((u128)1 << 32)

/* Master time in units of 2^-32 ns */
static u128 master;

static u128 make_time(uint64_t sec, uint32_t ns, uint64_t frac32)
{
    return ((u128)sec * NS_PER_SEC + ns) * FRAC_ONE + frac32;
}

void tm_reset(void)
{
    master = 0;
}

void tm_advance(uint64_t incr)
{
    master += incr;
}

/* Step by a signed offset with a 16-bit fraction; a result below zero,
   judged lead units before this cycle, restarts from zero */
void tm_step(int negative, uint64_t sec, uint32_t ns, uint32_t frac16, uint64_t lead)
{
    u128 offset = make_time(sec, ns, (uint64_t)frac16 << 16);
    if (!negative) {
        master += offset;
        return;
    }
    u128 base = master - lead;
    if (offset > base)
        master = lead;
    else
        master -= offset;
}

uint64_t tm_sec(void)
{
    return (uint64_t)(master / FRAC_ONE / NS_PER_SEC);
}

uint32_t tm_ns(void)
{
    return (uint32_t)((master / FRAC_ONE) % NS_PER_SEC);
}

uint32_t tm_frac16(void)
{
    return (uint32_t)((master % FRAC_ONE) >> 16);
}

/* Slave time minus master time advanced by a fraction of one increment, in ns */
double tm_error(uint64_t sec, uint32_t ns, uint32_t frac16, double fraction, uint64_t incr)
{
    u128 slave = make_time(sec, ns, (uint64_t)frac16 << 16);
    s128 diff = (s128)slave - (s128)master;
    double whole = (double)diff / 4294967296.0;
    return whole - fraction * ((double)incr / 4294967296.0);
}

/* Time given as parts minus master time in ns */
double tm_diff(uint64_t sec, uint32_t ns, uint32_t frac16)
{
    return tm_error(sec, ns, frac16, 0.0, 0);
}

/* First time minus second time, both as parts, in ns */
double tm_between(uint64_t sec_a, uint32_t ns_a, uint32_t frac16_a,
                  uint64_t sec_b, uint32_t ns_b, uint32_t frac16_b)
{
    u128 a = make_time(sec_a, ns_a, (uint64_t)frac16_a << 16);
    u128 b = make_time(sec_b, ns_b, (uint64_t)frac16_b << 16);
    s128 diff = (s128)a - (s128)b;
    return (double)diff / 4294967296.0;
}

#ifdef __cplusplus
}
#endif
