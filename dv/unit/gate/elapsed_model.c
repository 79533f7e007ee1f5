/* Elapsed-time reference model */

#include <stdint.h>

typedef unsigned __int128 u128;
typedef __int128 s128;

#define NS_PER_SEC 1000000000LL
#define FRAC_BITS 16
#define TOTAL_BITS 98
#define ELAPSED_FRAC_BITS 8
#define ELAPSED_BITS 72

#ifdef __cplusplus
extern "C" {
#endif

/* Signed difference of two times in 2^-16 ns, folded to a magnitude by the
   sign of the seconds first and of the sub-second fields when the seconds
   are equal. The magnitude is taken modulo 2^98 and cut to 1/256 ns. */
void elapsed_model(uint64_t minuend_sec, uint32_t minuend_ns, uint32_t minuend_frac,
                   uint64_t subtrahend_sec, uint32_t subtrahend_ns, uint32_t subtrahend_frac,
                   int *negative, int *overflow, uint64_t *magnitude_high,
                   uint64_t *magnitude_low)
{
    s128 seconds = (s128)minuend_sec - (s128)subtrahend_sec;
    s128 fields = ((s128)minuend_ns * 65536 + minuend_frac) -
                  ((s128)subtrahend_ns * 65536 + subtrahend_frac);
    s128 total = seconds * NS_PER_SEC * ((s128)1 << FRAC_BITS) + fields;
    int neg = seconds < 0 || (seconds == 0 && fields < 0);
    s128 folded = neg ? -total : total;
    u128 mask = ((u128)1 << TOTAL_BITS) - 1;
    u128 bits = (u128)folded & mask;
    u128 magnitude = (bits >> (FRAC_BITS - ELAPSED_FRAC_BITS)) & (((u128)1 << ELAPSED_BITS) - 1);

    *negative = neg;
    *overflow = folded < 0 || folded >= ((s128)1 << (ELAPSED_BITS + ELAPSED_FRAC_BITS));
    *magnitude_high = (uint64_t)(magnitude >> 64);
    *magnitude_low = (uint64_t)magnitude;
}

#ifdef __cplusplus
}
#endif
