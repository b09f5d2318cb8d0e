/*
 * llist_insert: sorted insertion into a singly linked list in memory.
 *
 * NNODES nodes from a static pool get pseudo-random 12-bit keys (so some
 * keys repeat) and are inserted one by one into a list kept in ascending
 * key order.  Each insertion walks the list from the head through a
 * pointer-to-pointer: every step loads a next pointer and then the key of
 * the node it points to, a load whose address comes from the previous load
 * (pointer chasing), and ends with two stores that splice the node in.
 * Equal keys are inserted after the existing ones, so the list is stable.
 *
 * Self-check (failure code in brackets):
 *   the list holds NNODES nodes [1], keys ascend [2], the key sum matches the
 *   sum of the inserted keys [3], equal keys keep insertion order [4].
 */
#include "kernel.h"

#define NNODES 100

struct node {
    uint64_t key;
    struct node *next;
};

static struct node pool[NNODES];
static struct node *head;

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

NOINLINE int list_check(const struct node *h, uint64_t want_sum)
{
    unsigned count = 0;
    uint64_t sum = 0;
    const struct node *prev = NULL;

    for (const struct node *p = h; p != NULL; p = p->next) {
        if (prev != NULL) {
            if (prev->key > p->key)
                return 2;
            if (prev->key == p->key && prev > p)   /* pool order == insertion order */
                return 4;
        }
        sum += p->key;
        count++;
        prev = p;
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

    for (int i = 0; i < NNODES; i++) {
        uint64_t key = lcg_next(&s) >> 52;   /* 12-bit keys: duplicates happen */
        pool[i].key = key;
        sum += key;
        list_insert(&head, &pool[i]);
    }
    return list_check(head, sum);
}
