/* Cycle-phase reference model */

#include <stdint.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

/* Quotient and remainder of a 72-bit elapsed time by a cycle in ns */
void ets_phase_model(uint64_t elapsed_high, uint64_t elapsed_low, uint32_t cycle,
                     uint64_t *quotient, uint64_t *remainder)
{
    u128 elapsed = ((u128)elapsed_high << 64) | elapsed_low;
    u128 whole = elapsed >> 8;
    uint64_t frac = (uint64_t)(elapsed & 0xff);

    *quotient = (uint64_t)(whole / cycle);
    *remainder = (uint64_t)(whole % cycle) * 256u + frac;
}

/* floor(2^(63 + n) / C), returned as its top bit and low 64 bits */
void ets_phase_recip_model(uint32_t cycle, uint32_t *recip_high, uint64_t *recip_low)
{
    int n = 0;
    u128 recip;

    while (n < 32 && (cycle >> n) != 0)
        n++;
    recip = ((u128)1 << (63 + n)) / cycle;
    *recip_high = (uint32_t)(recip >> 64);
    *recip_low = (uint64_t)recip;
}

#ifdef __cplusplus
}
#endif
