/* Binary search tree built from generated keys, then searched */
#include "workload.h"

#define NODES 700
#define LOOKUPS 800
#define NONE (-1)

struct node {
    uint32_t key;
    int16_t left;
    int16_t right;
};

static struct node nodes[NODES];
static int used;

/* Returns 0 when the key is already in the tree */
static int insert(uint32_t key)
{
    if (used == 0) {
        nodes[0].key = key;
        nodes[0].left = NONE;
        nodes[0].right = NONE;
        used = 1;
        return 1;
    }

    int at = 0;
    for (;;) {
        int16_t *link;
        if (key < nodes[at].key)
            link = &nodes[at].left;
        else if (key > nodes[at].key)
            link = &nodes[at].right;
        else
            return 0;

        if (*link == NONE) {
            nodes[used].key = key;
            nodes[used].left = NONE;
            nodes[used].right = NONE;
            *link = (int16_t)used++;
            return 1;
        }
        at = *link;
    }
}

static int contains(uint32_t key)
{
    int at = used ? 0 : NONE;
    while (at != NONE) {
        if (key == nodes[at].key)
            return 1;
        at = key < nodes[at].key ? nodes[at].left : nodes[at].right;
    }
    return 0;
}

/* In-order walk that checks the order and counts the nodes */
static int walk(int at, uint32_t *last, int *first)
{
    int count = 0;
    while (at != NONE) {
        count += walk(nodes[at].left, last, first);
        if (!*first && nodes[at].key <= *last)
            return -NODES;
        *first = 0;
        *last = nodes[at].key;
        count++;
        at = nodes[at].right;
    }
    return count;
}

int main(void)
{
    uint32_t seed = 0xb57ee001u;
    int inserted = 0;

    while (used < NODES)
        inserted += insert(next_random(&seed) & 0xfffff);

    uint32_t last = 0;
    int first = 1;
    if (inserted != NODES || walk(0, &last, &first) != NODES)
        return 1;

    /* Every other lookup replays the insertion sequence, so it must hit */
    uint32_t replay = 0xb57ee001u;
    int hits = 0;
    int expected = 0;
    for (int i = 0; i < LOOKUPS; i++) {
        if (i & 1) {
            hits += contains(next_random(&replay) & 0xfffff);
            expected++;
        } else {
            hits += contains(next_random(&seed) & 0xfffff);
        }
    }
    return hits < expected;
}
