# Indirect targets that only a history of HIST conditional branches can tell apart

#ifndef HIST
#error "HIST must be defined"
#endif

# Per iteration: two key branches, FILL filler branches, the indirect jump and
# call, and the loop branch, so that the keys sit at HIST-2 and HIST-1 in the
# history seen by the jump and the loop branch at HIST.
#define FILL (HIST - 3)
#define WORDS ((FILL + 63) / 64)
#define ITERATIONS (36000 / (HIST + 4))

        .macro  test_bit value, count
        .balign 16
        andi    t1, \value, 1
        srli    \value, \value, 1
        beqz    t1, 1f
        addi    \count, \count, 1
1:
        .endm

        .section .rodata
        .balign 8
jump_table:
        .dword  arm0, arm1, arm2, arm3
call_table:
        .dword  add21, add22, add23, add20

        .bss
        .balign 8
patterns:
        .space  2 * WORDS * 8

        .text
        .globl  main
main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      t3, 0x2545f4914f6cdd1d
        li      a6, 0
        li      a7, 0

        # Two filler patterns from the generator. Fresh random filler in every
        # iteration would make every history unique, and no table could learn
        # it. The second pattern is the complement of the first, so that every
        # filler branch is taken in one of them and gets its BTB slot.
        la      t6, patterns
        li      a4, WORDS
fill_patterns:
        slli    t0, t3, 13
        xor     t3, t3, t0
        srli    t0, t3, 7
        xor     t3, t3, t0
        slli    t0, t3, 17
        xor     t3, t3, t0
        sd      t3, 0(t6)
        not     t0, t3
        sd      t0, WORDS * 8(t6)
        addi    t6, t6, 8
        addi    a4, a4, -1
        bnez    a4, fill_patterns

        li      a4, ITERATIONS
iteration:
        # Next key and pattern
        slli    t0, t3, 13
        xor     t3, t3, t0
        srli    t0, t3, 7
        xor     t3, t3, t0
        slli    t0, t3, 17
        xor     t3, t3, t0
        andi    t4, t3, 3
        srli    t0, t3, 2
        andi    t0, t0, 1
        li      t1, WORDS * 8
        mul     t0, t0, t1
        la      t6, patterns
        add     t6, t6, t0

        # The reference sum follows the key without any branch
        addi    a7, a7, 3
        slli    t0, t4, 1
        add     a7, a7, t0
        addi    t0, t4, 1
        andi    t0, t0, 3
        addi    t0, t0, 20
        add     a7, a7, t0

        # Key branches, one bit each
        .balign 32
        mv      t5, t4
        test_bit t5, a3
        test_bit t5, a3

        # Filler from the chosen pattern, one branch per 16 bytes, so that
        # every one gets a BTB slot and pushes a history bit
        .rept   FILL / 64
        ld      t5, 0(t6)
        addi    t6, t6, 8
        .rept   64
        test_bit t5, a2
        .endr
        .endr
        ld      t5, 0(t6)
        .rept   FILL % 64
        test_bit t5, a2
        .endr

        # The jump starts its own window, so that no filler branch shares its block
        .balign 32
        slli    t0, t4, 3
        la      t1, jump_table
        add     t0, t0, t1
        ld      a5, 0(t0)
        jr      a5

        # Every target in a window of its own, so that the BTB can hold every jump and return
        .balign 32
arm0:
        addi    a6, a6, 3
        j       join
        .balign 32
arm1:
        addi    a6, a6, 5
        j       join
        .balign 32
arm2:
        addi    a6, a6, 7
        j       join
        .balign 32
arm3:
        addi    a6, a6, 9

        .balign 32
join:
        slli    t0, t4, 3
        la      t1, call_table
        add     t0, t0, t1
        ld      a5, 0(t0)
        jalr    a5

        # The loop branch stays short and taken, because the assembler would
        # turn a branch back over a long body into a jump past a branch that
        # is never taken and never enters the BTB
        addi    a4, a4, -1
        bnez    a4, again

        # Nonzero when a jump or call went to the wrong target
        sub     a0, a6, a7
        snez    a0, a0
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret
again:
        j       iteration

        .balign 32
add20:
        addi    a6, a6, 20
        ret
        .balign 32
add21:
        addi    a6, a6, 21
        ret
        .balign 32
add22:
        addi    a6, a6, 22
        ret
        .balign 32
add23:
        addi    a6, a6, 23
        ret
