/*
 * quicksort: in-place recursive quicksort of NELEM unsigned 64-bit values.
 *
 * Hoare partitioning around the middle element; the routine recurses into
 * the smaller part and loops on the larger one, as production quicksorts
 * do, so the stack holds a few frames of saved registers and return
 * addresses.  The memory traffic is two converging scans of loads over the
 * array, swaps (two loads, two stores), and call-frame spills and reloads.
 * The values are full 64-bit LCG outputs with a few forced duplicates.
 *
 * Self-check (failure code in brackets): the result ascends [1], and the
 * wrapping sum [2] and the xor [3] of all elements are unchanged by the sort.
 */
#include "kernel.h"

#define NELEM 256

static uint64_t arr[NELEM];

NOINLINE void quicksort(uint64_t *a, long lo, long hi)
{
    while (lo < hi) {
        uint64_t pivot = a[lo + (hi - lo) / 2];
        long i = lo - 1;
        long j = hi + 1;

        for (;;) {
            do { i++; } while (a[i] < pivot);
            do { j--; } while (a[j] > pivot);
            if (i >= j)
                break;
            uint64_t t = a[i];
            a[i] = a[j];
            a[j] = t;
        }
        /* recurse on the smaller half, loop on the larger one */
        if (j - lo < hi - j) {
            quicksort(a, lo, j);
            lo = j + 1;
        } else {
            quicksort(a, j + 1, hi);
            hi = j;
        }
    }
}

int main(void)
{
    uint64_t s = 0x9a1cULL;
    uint64_t sum = 0, x = 0;

    for (int i = 0; i < NELEM; i++) {
        uint64_t v = lcg_next(&s);
        if ((i % 17) == 5)
            v = arr[i / 2];          /* a few duplicates */
        arr[i] = v;
        sum += v;
        x ^= v;
    }

    quicksort(arr, 0, NELEM - 1);

    uint64_t sum2 = 0, x2 = 0;
    for (int i = 0; i < NELEM; i++) {
        if (i > 0 && arr[i - 1] > arr[i])
            return 1;
        sum2 += arr[i];
        x2 ^= arr[i];
    }
    if (sum2 != sum)
        return 2;
    if (x2 != x)
        return 3;
    return 0;
}
