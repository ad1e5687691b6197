# Two conditional branches in one 32-byte fetch block

#define ITERATIONS 12000

        .text
        .globl  main
main:
        li      a5, ITERATIONS
        li      a4, 0
        .balign 32

        # First branch taken one time in eight, to a point before the second
near_loop:
        andi    a3, a5, 7
        beqz    a3, near_skip
        addi    a4, a4, 1
near_skip:
        addi    a5, a5, -1
        bnez    a5, near_loop
        li      a5, ITERATIONS
        j       far_loop

        # The .org fails to assemble if a loop outgrows its block. The zero
        # padding after each loop is never executed.
        .org    near_loop + 32

        # First branch taken one time in sixteen, out of the block past the second
far_loop:
        addi    a5, a5, -1
        andi    a3, a5, 15
        beqz    a3, far_out
        bnez    a5, far_loop
        j       done
        .org    far_loop + 32

far_out:
        addi    a4, a4, 2
        bnez    a5, far_loop

done:
        li      a0, 0
        ret
