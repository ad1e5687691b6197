/* Threaded-code interpreter counting primes by trial division */
#include "workload.h"

#define LIMIT 400

enum opcode {
    OP_PUSH,
    OP_LOAD,
    OP_STORE,
    OP_INC,
    OP_ADD,
    OP_MUL,
    OP_REM,
    OP_GT,
    OP_JZ,
    OP_JNZ,
    OP_JMP,
    OP_HALT
};

/* r0 candidate, r1 divisor, r2 prime count, r3 sum of primes */
static const int32_t program[] = {
    OP_PUSH, 2, OP_STORE, 0,
    OP_PUSH, 0, OP_STORE, 2,
    OP_PUSH, 0, OP_STORE, 3,
    /* 12: candidate */
    OP_PUSH, 2, OP_STORE, 1,
    /* 16: divisor, prime once divisor squared passes the candidate */
    OP_LOAD, 1, OP_LOAD, 1, OP_MUL, OP_LOAD, 0, OP_GT, OP_JNZ, 37,
    OP_LOAD, 0, OP_LOAD, 1, OP_REM, OP_JZ, 46,
    OP_INC, 1, OP_JMP, 16,
    /* 37: prime */
    OP_INC, 2, OP_LOAD, 3, OP_LOAD, 0, OP_ADD, OP_STORE, 3,
    /* 46: next */
    OP_INC, 0, OP_LOAD, 0, OP_PUSH, LIMIT, OP_GT, OP_JZ, 12,
    OP_LOAD, 2, OP_PUSH, 100000, OP_MUL, OP_LOAD, 3, OP_ADD,
    OP_HALT
};

/* Every handler ends in its own indirect jump. The build adds
   -fno-crossjumping, because at -O2 alone GCC merges the dispatch tails of
   OP_JZ and OP_JNZ. */
#define NEXT goto *dispatch[*pc++]

static int32_t run(const int32_t *code)
{
    static void *const dispatch[] = {
        &&op_push, &&op_load, &&op_store, &&op_inc, &&op_add, &&op_mul,
        &&op_rem, &&op_gt, &&op_jz, &&op_jnz, &&op_jmp, &&op_halt
    };
    int32_t stack[16];
    int32_t registers[4] = {0, 0, 0, 0};
    int32_t *top = stack;
    const int32_t *pc = code;
    int32_t value;

    NEXT;

op_push:
    *top++ = *pc++;
    NEXT;
op_load:
    *top++ = registers[*pc++];
    NEXT;
op_store:
    registers[*pc++] = *--top;
    NEXT;
op_inc:
    registers[*pc++]++;
    NEXT;
op_add:
    value = *--top;
    top[-1] += value;
    NEXT;
op_mul:
    value = *--top;
    top[-1] *= value;
    NEXT;
op_rem:
    value = *--top;
    top[-1] %= value;
    NEXT;
op_gt:
    value = *--top;
    top[-1] = top[-1] > value;
    NEXT;
op_jz:
    pc = *--top == 0 ? code + *pc : pc + 1;
    NEXT;
op_jnz:
    pc = *--top != 0 ? code + *pc : pc + 1;
    NEXT;
op_jmp:
    pc = code + *pc;
    NEXT;
op_halt:
    return *--top;
}

int main(void)
{
    int32_t count = 0;
    int32_t sum = 0;

    for (int32_t candidate = 2; candidate <= LIMIT; candidate++) {
        int32_t divisor = 2;
        while (divisor * divisor <= candidate && candidate % divisor != 0)
            divisor++;
        if (divisor * divisor > candidate) {
            count++;
            sum += candidate;
        }
    }

    return run(program) != count * 100000 + sum;
}
