// ============================================================================
// ctlt_muldiv.S  Multiply-use and divide timing with edge operands
// ============================================================================

        .text
        .globl  main
main:
        li      s0, 0x80000000
        li      s1, -1
        li      s2, 7
        li      s3, -7
        li      s4, 0x7FFFFFFF
        li      s5, 0

// Multiply, use in the next instruction and two later
        mul     t0, s2, s3
        add     t1, t0, s2
        mulh    t2, s0, s0
        nop
        add     t3, t2, t2
        mulhsu  t4, s1, s1
        mulhu   t5, s1, s1
        add     t6, t4, t5
        mul     zero, s2, s2
        addi    t0, zero, 1

// Back-to-back dependent multiplies
        mul     t0, s2, s2
        mul     t1, t0, s2
        mul     t2, t1, t0
        mulh    t3, s4, s4
        mulhsu  t4, s0, s4
        mulhu   t5, s0, s4

// Divide, every kind, ordinary operands
        div     a0, s3, s2
        divu    a1, s3, s2
        rem     a2, s3, s2
        remu    a3, s3, s2
        div     a4, s4, s3
        rem     a5, s4, s3

// Division by zero
        div     a0, s2, s5
        divu    a1, s2, s5
        rem     a2, s3, s5
        remu    a3, s3, s5
        div     a4, s5, s5

// Overflow
        div     a0, s0, s1
        rem     a1, s0, s1
        divu    a2, s0, s1
        remu    a3, s0, s1

// Dividend zero, divisor one, largest values
        div     a0, s5, s3
        li      t0, 1
        divu    a1, s1, t0
        remu    a2, s1, s4
        div     a3, s0, s0
        rem     a4, s4, s0

// Divide then dependent, divide after a dependent multiply
        div     a0, s4, s2
        add     a1, a0, a0
        mul     t0, s2, s2
        div     t1, t0, s2
        rem     t2, t1, s2
        addi    t3, t2, 1

// Load feeding a divide, divide feeding a branch
        la      t4, operand
        lw      t5, 0(t4)
        divu    t6, t5, s2
        beqz    t6, fail
        j       mbp_pass

fail:
        li      a0, 2
        j       mbp_exit

        .data
        .align  2
operand:
        .word   1000
