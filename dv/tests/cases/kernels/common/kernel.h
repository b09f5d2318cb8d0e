/* Kernel helpers */
#ifndef RONDA_KERNEL_H
#define RONDA_KERNEL_H

#include <stdint.h>
#include <stddef.h>

#define NOINLINE __attribute__((noinline))

/* Step the 64-bit LCG with the MMIX constants */
static inline uint64_t lcg_next(uint64_t *state)
{
    *state = *state * 6364136223846793005ULL + 1442695040888963407ULL;
    return *state;
}

/* Scramble a value with the MurmurHash3 finalizer */
static inline uint64_t mix64(uint64_t x)
{
    x ^= x >> 33;
    x *= 0xff51afd7ed558ccdULL;
    x ^= x >> 33;
    x *= 0xc4ceb9fe1a85ec53ULL;
    x ^= x >> 33;
    return x;
}

int main(void);

#endif
