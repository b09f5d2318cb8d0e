/* Register spill loop kernel */
#ifdef KERNEL_HOST_REF
#include <stdio.h>
#endif
#include "kernel.h"

#define NTAB  64
#define ITERS 150

/* Take SPILL_EXPECTED from a host build of this file with -DKERNEL_HOST_REF. */
#define SPILL_EXPECTED 0x2efefb7508c98830ULL

uint64_t spill_tab[NTAB];
volatile uint64_t spill_result;

#define ROT(x, r) (((x) << (r)) | ((x) >> (64 - (r))))
#define MIX(a, b, c, r) a += ROT((b) ^ (c), r)

/* The loop only spills when built with the -ffixed flags of kernels.mk. */
NOINLINE uint64_t spill_kernel(const uint64_t *t, unsigned iters)
{
    uint64_t v0 = 1, v1 = 2, v2 = 3, v3 = 4, v4 = 5, v5 = 6, v6 = 7, v7 = 8;
    uint64_t v8 = 9, v9 = 10, v10 = 11, v11 = 12, v12 = 13, v13 = 14, v14 = 15, v15 = 16;

    for (unsigned i = 0; i < iters; i++) {
        /* Load three table entries */
        uint64_t x = t[i & (NTAB - 1)];
        uint64_t y = t[(i * 7 + 3) & (NTAB - 1)];
        uint64_t z = t[(i * 13 + 5) & (NTAB - 1)];

        /* Make twelve temporaries live at once */
        uint64_t w0 = v0 ^ x, w1 = v1 + y, w2 = v2 ^ z, w3 = v3 + x;
        uint64_t w4 = ROT(v4, 9) ^ y, w5 = v5 - z, w6 = v6 ^ (x >> 3), w7 = v7 + (y << 2);
        uint64_t w8 = v8 ^ w0, w9 = v9 + w1, w10 = v10 ^ w2, w11 = v11 + w3;

        /* Fold them into the sixteen state values */
        MIX(v0, w11, w4, 7);  MIX(v1, w10, w5, 11);  MIX(v2, w9, w6, 13);   MIX(v3, w8, w7, 17);
        MIX(v4, w7, w0, 19);  MIX(v5, w6, w1, 23);   MIX(v6, w5, w2, 29);   MIX(v7, w4, w3, 31);
        MIX(v8, w3, w8, 37);  MIX(v9, w2, w9, 41);   MIX(v10, w1, w10, 43); MIX(v11, w0, w11, 47);
        MIX(v12, v0, v11, 3); MIX(v13, v12, v1, 5);  MIX(v14, v13, v2, 9);  MIX(v15, v14, v3, 15);
        MIX(v0, v15, v12, 21);
    }
    return v0 ^ v1 ^ v2 ^ v3 ^ v4 ^ v5 ^ v6 ^ v7 ^ v8 ^ v9 ^ v10 ^ v11 ^ v12 ^ v13 ^ v14 ^ v15;
}

/* Fill the table from the LCG */
static void spill_init(void)
{
    uint64_t s = 0x5eed0001ULL;
    for (int i = 0; i < NTAB; i++)
        spill_tab[i] = lcg_next(&s);
}

/* Print the expected value on the host */
#ifdef KERNEL_HOST_REF
int main(void)
{
    spill_init();
    printf("0x%016llxULL\n", (unsigned long long)spill_kernel(spill_tab, ITERS));
    return 0;
}
#else
/* Compare with the host result */
int main(void)
{
    spill_init();
    spill_result = spill_kernel(spill_tab, ITERS);
    return spill_result == SPILL_EXPECTED ? 0 : 1;
}
#endif
