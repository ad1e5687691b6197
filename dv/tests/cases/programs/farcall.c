/* Calls through a pointer table to code 2 MB and 8 MB away from .text */
#include "workload.h"

#define ROUNDS 3000

/* farcall.ld places .mid at 0x210000 and .far at 0x810000 */
#define MID __attribute__((noinline, section(".mid")))
#define FAR __attribute__((noinline, section(".far")))

typedef uint32_t (*operation)(uint32_t, uint32_t);

__attribute__((noinline)) static uint32_t near_add(uint32_t a, uint32_t b)
{
    return a + b;
}

__attribute__((noinline)) static uint32_t near_mix(uint32_t a, uint32_t b)
{
    return (a ^ b) * 0x9e3779b1u;
}

MID static uint32_t mid_rotate(uint32_t a, uint32_t b)
{
    return (a << (b & 31)) | (a >> (-b & 31));
}

FAR static uint32_t far_scale(uint32_t a, uint32_t b)
{
    return a * (b | 1);
}

FAR static uint32_t far_fold(uint32_t a, uint32_t b)
{
    return a - (b >> 3) + (a >> 16);
}

/* Calls back into .text and .mid, so the far segment has indirect calls of its own */
static operation const callbacks[2] = {near_add, mid_rotate};

FAR static uint32_t far_twice(uint32_t a, uint32_t b)
{
    operation callback = callbacks[b >> 31];
    return callback(callback(a, b), b >> 1);
}

static operation const table[8] = {
    near_add, far_scale, near_mix, far_fold, mid_rotate, far_twice, near_add, far_scale
};

static uint32_t reference(unsigned index, uint32_t a, uint32_t b)
{
    uint32_t twice;
    if (index == 0 || index == 6)
        return a + b;
    if (index == 1 || index == 7)
        return a * (b | 1);
    if (index == 2)
        return (a ^ b) * 0x9e3779b1u;
    if (index == 3)
        return a - (b >> 3) + (a >> 16);
    if (index == 4)
        return (a << (b & 31)) | (a >> (-b & 31));
    if (b >> 31) {
        twice = (a << (b & 31)) | (a >> (-b & 31));
        return (twice << ((b >> 1) & 31)) | (twice >> (-(b >> 1) & 31));
    }
    return a + b + (b >> 1);
}

int main(void)
{
    uint32_t seed = 0xfa7ca11u;
    uint32_t value = 1;
    uint32_t check = 1;

    /* Mostly a fixed cycle through the table, with one call in four at random */
    for (int round = 0; round < ROUNDS; round++) {
        uint32_t random = next_random(&seed) | (uint32_t)(round & 1) << 31;
        unsigned index = (random & 3) ? (unsigned)round & 7 : (random >> 2) & 7;
        value = table[index](value, random);
        check = reference(index, check, random);
    }
    return value != check;
}
