/* Recursive quicksort kernel */
#include "kernel.h"

#define NELEM 256

static uint64_t arr[NELEM];

/* Partition around the middle element */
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

        /* Recurse on the smaller part and loop on the larger */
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

    /* Fill the array with a few duplicates */
    for (int i = 0; i < NELEM; i++) {
        uint64_t v = lcg_next(&s);
        if ((i % 17) == 5)
            v = arr[i / 2];
        arr[i] = v;
        sum += v;
        x ^= v;
    }

    quicksort(arr, 0, NELEM - 1);

    /* Check order, sum and xor */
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
