/* Hash table update kernel */
#include "kernel.h"

/* NBUCKET must be a power of two, because probing wraps with a mask. */
#define NBUCKET 256
#define NKEYS   150
#define NUPDATE 1200

struct bucket {
    uint64_t key;
    uint64_t count;
    uint64_t last;
};

static struct bucket table[NBUCKET];
static uint32_t shadow[NKEYS];

/* Set bit 0 so that no key is 0, which marks an empty bucket. */
static inline uint64_t key_of(unsigned j)
{
    return mix64(j + 1) | 1;
}

static inline unsigned home_of(uint64_t key)
{
    return (unsigned)((key * 0x9e3779b97f4a7c15ULL) >> 56) & (NBUCKET - 1);
}

/* Claim and count with atomics */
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
/* Claim and count with plain loads and stores */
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

/* Probe linearly from the home bucket */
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
    return NULL;
}

/* Look a key up without claiming */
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

    /* Update the table and the shadow counts */
    for (unsigned u = 0; u < NUPDATE; u++) {
        unsigned j = (unsigned)((lcg_next(&s) >> 33) % NKEYS);
        if (hash_update(key_of(j), u) == NULL)
            return 3;
        shadow[j]++;
    }

    /* Check every count against the shadow */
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

    /* Count the occupied buckets */
    unsigned used = 0;
    for (unsigned i = 0; i < NBUCKET; i++)
        used += table[i].key != 0;
    if (used != NKEYS)
        return 4;
    return 0;
}
