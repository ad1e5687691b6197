# Full-width indirect calls, jumps and returns, and calls linked through t0

#define ROUNDS 4000
#define DEPTH 20

        .section .rodata
        .balign 8
leaf_table:
        .dword  leaf_wide
        .dword  leaf_short
        .dword  leaf_wide
        .dword  leaf_t0_entry

        .text
        .globl  main
main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        sd      s1, 0(sp)
        li      s1, ROUNDS
        li      a0, 0

round:
        # Indirect call through the table
        andi    a3, s1, 3
        slli    a3, a3, 3
        la      a5, leaf_table
        add     a5, a5, a3
        ld      a5, 0(a5)
        .option push
        .option norvc
        jalr    ra, 0(a5)
        .option pop

        # Calls that link through t0
        jal     t0, millicode_short
        jal     t0, millicode_wide
        la      a5, millicode_wide
        jalr    t0, 0(a5)

        # Full-width computed jump into one of two arms
        andi    a3, s1, 1
        slli    a3, a3, 3
        la      a5, arm_zero
        add     a5, a5, a3
        .option push
        .option norvc
        jalr    zero, 0(a5)
arm_zero:
        addi    a0, a0, 5
        jal     zero, arms_done
arm_one:
        addi    a0, a0, 7
        .option pop
arms_done:

        # Recursion every sixteenth round, deeper than the return stack
        andi    a3, s1, 15
        bnez    a3, next_round
        li      a1, DEPTH
        call    descend

next_round:
        addi    s1, s1, -1
        bnez    s1, round

        ld      s1, 0(sp)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        .option push
        .option norvc
leaf_wide:
        addi    a0, a0, 1
        jalr    zero, 0(ra)
        .option pop

leaf_short:
        addi    a0, a0, 2
        ret

# Reached through the table with ra as link, so it returns through ra
leaf_t0_entry:
        mv      t1, ra
        jal     t0, millicode_short
        mv      ra, t1
        ret

millicode_short:
        addi    a0, a0, 3
        jr      t0

        .option push
        .option norvc
millicode_wide:
        addi    a0, a0, 4
        jalr    zero, 0(t0)
        .option pop

descend:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        addi    a1, a1, -1
        beqz    a1, descend_bottom
        call    descend
descend_bottom:
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret
