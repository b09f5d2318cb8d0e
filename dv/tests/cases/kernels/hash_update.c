/*
 * hash_update: open-addressing hash table with read-modify-write updates.
 *
 * A table of NBUCKET buckets {key, count, last} (key 0 = empty) counts
 * NUPDATE occurrences drawn from NKEYS distinct 64-bit keys.  Each update
 * hashes the key, probes linearly from the home bucket (loads of bucket
 * keys), claims an empty bucket by storing the key, then read-modify-writes
 * the bucket's count and overwrites its last-update stamp.  A shadow array
 * indexed directly by key number is updated the same way (a second,
 * independent read-modify-write stream).  The load factor is about 0.6, so
 * clusters form and probes are sometimes several buckets long.
 *
 * Atomics: the default build uses plain loads and stores only (the LSU
 * does not accept atomics yet).  Build with -DHASH_USE_AMO to claim buckets
 * with a compare-and-swap (lr.d/sc.d loop) and increment counts with
 * amoadd.d instead; dv/kernels.mk does that for HASH_USE_AMO=1.
 *
 * Self-check (failure code in brackets): every key's count equals its
 * shadow count [1], the counts add up to NUPDATE [2], every key is found
 * [3], and the number of occupied buckets equals NKEYS [4].
 */
#include "kernel.h"

#define NBUCKET 256          /* power of two */
#define NKEYS   150
#define NUPDATE 1200

struct bucket {
    uint64_t key;
    uint64_t count;
    uint64_t last;
};

static struct bucket table[NBUCKET];
static uint32_t shadow[NKEYS];

static inline uint64_t key_of(unsigned j)
{
    return mix64(j + 1) | 1;          /* never 0 (0 marks an empty bucket) */
}

static inline unsigned home_of(uint64_t key)
{
    return (unsigned)((key * 0x9e3779b97f4a7c15ULL) >> 56) & (NBUCKET - 1);
}

#ifdef HASH_USE_AMO
static inline int claim(uint64_t *slot, uint64_t key)
{
    uint64_t expected = 0;
    if (__atomic_compare_exchange_n(slot, &expected, key, 0,
                                    __ATOMIC_ACQ_REL, __ATOMIC_ACQUIRE))
        return 1;
    return expected == key;
}
static inline void count_add(uint64_t *p)
{
    __atomic_fetch_add(p, 1, __ATOMIC_RELAXED);
}
#else
static inline int claim(uint64_t *slot, uint64_t key)
{
    if (*slot == 0) {
        *slot = key;
        return 1;
    }
    return *slot == key;
}
static inline void count_add(uint64_t *p)
{
    *p += 1;
}
#endif

NOINLINE struct bucket *hash_update(uint64_t key, uint64_t stamp)
{
    unsigned i = home_of(key);

    for (unsigned n = 0; n < NBUCKET; n++) {
        struct bucket *b = &table[i];
        if (b->key == key || (b->key == 0 && claim(&b->key, key))) {
            count_add(&b->count);
            b->last = stamp;
            return b;
        }
        i = (i + 1) & (NBUCKET - 1);
    }
    return NULL;                      /* table full: cannot happen here */
}

NOINLINE const struct bucket *hash_find(uint64_t key)
{
    unsigned i = home_of(key);

    for (unsigned n = 0; n < NBUCKET; n++) {
        const struct bucket *b = &table[i];
        if (b->key == key)
            return b;
        if (b->key == 0)
            return NULL;
        i = (i + 1) & (NBUCKET - 1);
    }
    return NULL;
}

int main(void)
{
    uint64_t s = 0x4a5bULL;

    for (unsigned u = 0; u < NUPDATE; u++) {
        unsigned j = (unsigned)((lcg_next(&s) >> 33) % NKEYS);
        if (hash_update(key_of(j), u) == NULL)
            return 3;
        shadow[j]++;
    }

    uint64_t total = 0;
    for (unsigned j = 0; j < NKEYS; j++) {
        const struct bucket *b = hash_find(key_of(j));
        if (b == NULL)
            return 3;
        if (b->count != shadow[j])
            return 1;
        total += b->count;
    }
    if (total != NUPDATE)
        return 2;

    unsigned used = 0;
    for (unsigned i = 0; i < NBUCKET; i++)
        used += table[i].key != 0;
    if (used != NKEYS)
        return 4;
    return 0;
}
