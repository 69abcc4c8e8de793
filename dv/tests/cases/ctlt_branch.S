// ============================================================================
// ctlt_branch.S  Branch and jump timing
// ============================================================================

        .text
        .globl  main
main:
        mv      s1, ra
        li      t0, 1
        li      t1, -1
        li      s0, 0

// Not taken, every condition
        beq     t0, t1, fail
        bne     t0, t0, fail
        blt     t0, t1, fail
        bge     t1, t0, fail
        bltu    t1, t0, fail
        bgeu    t0, t1, fail

// Taken, every condition
        beq     t0, t0, 1f
        j       fail
1:      bne     t0, t1, 2f
        j       fail
2:      blt     t1, t0, 3f
        j       fail
3:      bge     t0, t1, 4f
        j       fail
4:      bltu    t0, t1, 5f
        j       fail
5:      bgeu    t1, t0, 6f
        j       fail

// Branch at a branch target, backwards and forwards
6:      j       8f
7:      j       9f
8:      j       7b
9:      addi    s0, s0, 1

// Branch on the result just computed
        addi    t2, zero, 5
        bne     t2, zero, 10f
        j       fail
10:     sub     t2, t2, t0
        bnez    t2, 10b

// Taken then not taken, back to back
        beq     t0, t0, 11f
11:     beq     t0, zero, fail
        bne     t0, zero, 12f
12:     nop

// Branch on a product
        li      t3, 3
        mul     t4, t3, t3
        addi    t5, zero, 9
        beq     t4, t5, 13f
        j       fail
13:     mul     t4, t3, t0
        bne     t4, t3, fail

// Calls and returns
        jal     ra, leaf
        jal     ra, leaf
        la      t6, leaf
        jalr    ra, 0(t6)
        jalr    ra, 4(t6)
        la      ra, 14f
        jalr    ra, 0(ra)
        j       fail
14:     jal     zero, 15f
        j       fail
15:     auipc   t6, 0
        jalr    zero, 12(t6)
        j       fail
        addi    s0, s0, 1

// Branch to a jump to the next instruction
        beq     zero, zero, 16f
16:     j       17f
17:     addi    s0, s0, 1
        mv      ra, s1
        j       mbp_pass

leaf:
        addi    s0, s0, 1
        addi    s0, s0, 1
        ret

fail:
        li      a0, 2
        j       mbp_exit
