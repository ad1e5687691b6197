# Loop-exit pattern that repeats every PERIOD conditional branches

#ifndef PERIOD
#error "PERIOD must be defined"
#endif

#define BRANCHES 40000
#define REPEATS (BRANCHES / PERIOD)

        .text
        .globl  main
main:
        li      a4, REPEATS

        # The inner branch is taken PERIOD-2 times and then falls through,
        # so only a history of about PERIOD branches sees the exit coming.
outer:
        li      a5, PERIOD - 1
inner:
        addi    a5, a5, -1
        bnez    a5, inner

        addi    a4, a4, -1
        bnez    a4, outer

        li      a0, 0
        ret
