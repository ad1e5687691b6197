/* Open-addressing hash table with linear probing over generated keys */
#include "workload.h"

#define SLOTS 1024
#define KEYS 700
#define ROUNDS 3
#define EMPTY 0u

static uint32_t keys[SLOTS];
static uint16_t counts[SLOTS];

static unsigned slot_of(uint32_t key)
{
    return (key * 0x9e3779b1u) >> 22;
}

/* Returns the slot of the key, or -1 when it is absent */
static int find(uint32_t key)
{
    unsigned slot = slot_of(key);
    while (keys[slot] != EMPTY) {
        if (keys[slot] == key)
            return (int)slot;
        slot = (slot + 1) & (SLOTS - 1);
    }
    return -1;
}

static int add(uint32_t key)
{
    unsigned slot = slot_of(key);
    while (keys[slot] != EMPTY && keys[slot] != key)
        slot = (slot + 1) & (SLOTS - 1);
    if (keys[slot] == EMPTY) {
        keys[slot] = key;
        counts[slot] = 0;
    }
    counts[slot]++;
    return (int)slot;
}

int main(void)
{
    uint32_t seed = 0x6a5b7e11u;
    int total = 0;

    /* Small key range, so repeated keys are common */
    for (int i = 0; i < KEYS; i++)
        add((next_random(&seed) % 2000u) + 1);

    for (int slot = 0; slot < SLOTS; slot++)
        total += counts[slot];
    if (total != KEYS)
        return 1;

    /* Look up every key of the range and count what was added */
    for (int round = 0; round < ROUNDS; round++) {
        int found = 0;
        for (uint32_t key = 1; key <= 2000u; key++) {
            int slot = find(key);
            if (slot >= 0)
                found += counts[slot];
        }
        if (found != KEYS)
            return 2;
    }
    return 0;
}
