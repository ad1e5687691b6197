/* Stack bytecode interpreter running Collatz step counts */
#include "workload.h"

#define LIMIT 40

enum opcode {
    OP_PUSH,
    OP_LOAD,
    OP_STORE,
    OP_ADD,
    OP_SUB,
    OP_MUL,
    OP_AND,
    OP_SHR,
    OP_DUP,
    OP_LT,
    OP_JZ,
    OP_JNZ,
    OP_JMP,
    OP_HALT
};

/* r0 start value, r1 current value, r2 total steps */
static const int32_t program[] = {
    OP_PUSH, 1, OP_STORE, 0,
    OP_PUSH, 0, OP_STORE, 2,
    /* 8: outer */
    OP_LOAD, 0, OP_STORE, 1,
    /* 12: inner */
    OP_LOAD, 1, OP_PUSH, 1, OP_SUB, OP_JZ, 52,
    OP_LOAD, 1, OP_PUSH, 1, OP_AND, OP_JZ, 36,
    OP_LOAD, 1, OP_PUSH, 3, OP_MUL, OP_PUSH, 1, OP_ADD, OP_JMP, 41,
    /* 36: even */
    OP_LOAD, 1, OP_PUSH, 1, OP_SHR,
    /* 41: count */
    OP_STORE, 1, OP_LOAD, 2, OP_PUSH, 1, OP_ADD, OP_STORE, 2, OP_JMP, 12,
    /* 52: done */
    OP_LOAD, 0, OP_PUSH, 1, OP_ADD, OP_DUP, OP_STORE, 0, OP_PUSH, LIMIT, OP_LT, OP_JNZ, 8,
    OP_HALT
};

static int32_t run(const int32_t *code)
{
    int32_t stack[16];
    int32_t registers[4] = {0, 0, 0, 0};
    int depth = 0;
    int pc = 0;

    for (;;) {
        int32_t top;
        switch (code[pc++]) {
        case OP_PUSH:
            stack[depth++] = code[pc++];
            break;
        case OP_LOAD:
            stack[depth++] = registers[code[pc++]];
            break;
        case OP_STORE:
            registers[code[pc++]] = stack[--depth];
            break;
        case OP_ADD:
            top = stack[--depth];
            stack[depth - 1] += top;
            break;
        case OP_SUB:
            top = stack[--depth];
            stack[depth - 1] -= top;
            break;
        case OP_MUL:
            top = stack[--depth];
            stack[depth - 1] *= top;
            break;
        case OP_AND:
            top = stack[--depth];
            stack[depth - 1] &= top;
            break;
        case OP_SHR:
            top = stack[--depth];
            stack[depth - 1] >>= top;
            break;
        case OP_DUP:
            stack[depth] = stack[depth - 1];
            depth++;
            break;
        case OP_LT:
            top = stack[--depth];
            stack[depth - 1] = stack[depth - 1] < top;
            break;
        case OP_JZ:
            pc = stack[--depth] == 0 ? code[pc] : pc + 1;
            break;
        case OP_JNZ:
            pc = stack[--depth] != 0 ? code[pc] : pc + 1;
            break;
        case OP_JMP:
            pc = code[pc];
            break;
        case OP_HALT:
            return registers[2];
        default:
            return -1;
        }
    }
}

int main(void)
{
    int32_t expected = 0;

    for (int32_t start = 1; start < LIMIT; start++)
        for (int32_t value = start; value != 1; expected++)
            value = (value & 1) ? 3 * value + 1 : value >> 1;

    return run(program) != expected;
}
