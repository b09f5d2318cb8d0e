/* Shared helpers for the Ronda-LSU C kernels (freestanding, no libc). */
#ifndef RONDA_KERNEL_H
#define RONDA_KERNEL_H

#include <stdint.h>
#include <stddef.h>

#define NOINLINE __attribute__((noinline))

/* 64-bit LCG (Knuth MMIX constants): deterministic input data. */
static inline uint64_t lcg_next(uint64_t *state)
{
    *state = *state * 6364136223846793005ULL + 1442695040888963407ULL;
    return *state;
}

/* Mix function used to spread LCG output and derive keys. */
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
