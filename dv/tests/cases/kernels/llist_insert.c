/* Sorted linked list insertion kernel */
#include "kernel.h"

#define NNODES 100

struct node {
    uint64_t key;
    struct node *next;
};

static struct node pool[NNODES];
static struct node *head;

/* Insert after every equal key */
NOINLINE void list_insert(struct node **headp, struct node *n)
{
    struct node **pp = headp;
    struct node *cur;
    uint64_t key = n->key;

    while ((cur = *pp) != NULL && cur->key <= key)
        pp = &cur->next;
    n->next = cur;
    *pp = n;
}

/* Check count, order, sum and stability */
NOINLINE int list_check(const struct node *h, uint64_t want_sum)
{
    unsigned count = 0;
    uint64_t sum = 0;
    const struct node *prev = NULL;

    for (const struct node *p = h; p != NULL; p = p->next) {
        if (prev != NULL) {
            if (prev->key > p->key)
                return 2;
            /* Pool order is insertion order, so equal keys must ascend in address. */
            if (prev->key == p->key && prev > p)
                return 4;
        }
        sum += p->key;
        count++;
        prev = p;

        /* Stop at a cycle */
        if (count > NNODES)
            return 1;
    }
    if (count != NNODES)
        return 1;
    if (sum != want_sum)
        return 3;
    return 0;
}

int main(void)
{
    uint64_t s = 0x11571ULL;
    uint64_t sum = 0;

    /* Insert nodes with 12-bit keys, so some keys repeat */
    for (int i = 0; i < NNODES; i++) {
        uint64_t key = lcg_next(&s) >> 52;
        pool[i].key = key;
        sum += key;
        list_insert(&head, &pool[i]);
    }
    return list_check(head, sum);
}
