/* Calls and tail calls through function pointers */
#include "workload.h"

#define ROUNDS 5000

typedef uint32_t (*operation)(uint32_t, uint32_t);

__attribute__((noinline)) static uint32_t mix_add(uint32_t a, uint32_t b) { return a + b; }
__attribute__((noinline)) static uint32_t mix_xor(uint32_t a, uint32_t b) { return a ^ (b << 3); }
__attribute__((noinline)) static uint32_t mix_rotate(uint32_t a, uint32_t b) { return (a << (b & 31)) | (a >> (-b & 31)); }
__attribute__((noinline)) static uint32_t mix_multiply(uint32_t a, uint32_t b) { return a * (b | 1); }
__attribute__((noinline)) static uint32_t mix_subtract(uint32_t a, uint32_t b) { return a - (b >> 2); }

__attribute__((noinline)) static uint32_t mix_clamp(uint32_t a, uint32_t b)
{
    return a > b ? a - b : b - a;
}

static operation const table[8] = {
    mix_add, mix_xor, mix_rotate, mix_multiply, mix_subtract, mix_clamp, mix_add, mix_xor
};

/* Compiled as a tail call, so the pointer call becomes an indirect jump */
__attribute__((noinline)) static uint32_t dispatch(uint32_t index, uint32_t a, uint32_t b)
{
    return table[index & 7](a, b);
}

static uint32_t reference(uint32_t index, uint32_t a, uint32_t b)
{
    switch (index & 7) {
    case 0:
    case 6:
        return a + b;
    case 1:
    case 7:
        return a ^ (b << 3);
    case 2:
        return (a << (b & 31)) | (a >> (-b & 31));
    case 3:
        return a * (b | 1);
    case 4:
        return a - (b >> 2);
    default:
        return a > b ? a - b : b - a;
    }
}

int main(void)
{
    uint32_t seed = 0x600dbeefu;
    uint32_t value = 1;
    uint32_t check = 1;

    for (int round = 0; round < ROUNDS; round++) {
        uint32_t random = next_random(&seed);
        uint32_t index = random >> 4;

        /* Biased index so some call sites repeat their target */
        if (random & 0xc)
            index &= 3;
        value = (round & 3) ? table[index & 7](value, random) : dispatch(index, value, random);
        check = reference(index, check, random);
    }
    return value != check;
}
