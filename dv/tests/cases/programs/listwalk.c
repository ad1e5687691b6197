/* Linked-list build by sorted insertion, then repeated walks */
#include "workload.h"

#define NODES 260
#define WALKS 40

struct node {
    struct node *next;
    uint32_t key;
};

static struct node pool[NODES];

static struct node *insert_sorted(struct node *head, struct node *item)
{
    struct node **link = &head;

    while (*link && (*link)->key < item->key)
        link = &(*link)->next;
    item->next = *link;
    *link = item;
    return head;
}

int main(void)
{
    uint32_t seed = 0x11223344u;
    struct node *head = 0;
    uint32_t expected = 0;
    uint32_t total = 0;

    for (int i = 0; i < NODES; i++) {
        pool[i].key = next_random(&seed) & 0xffff;
        expected += pool[i].key;
        head = insert_sorted(head, &pool[i]);
    }

    /* Walk up to a key limit that rises each pass, the last pass covering every key */
    for (int walk = 0; walk < WALKS; walk++) {
        uint32_t limit = (uint32_t)(walk + 1) * 0x10000u / WALKS;
        for (struct node *item = head; item; item = item->next) {
            if (item->next && item->key > item->next->key)
                return 1;
            if (item->key >= limit)
                break;
            if (walk == WALKS - 1)
                total += item->key;
        }
    }
    return total != expected;
}
