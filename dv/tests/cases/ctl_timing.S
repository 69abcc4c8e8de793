# ============================================================================
# ctl_timing.S  Hazard penalties measured with mcycle
# ============================================================================

# Two mcycle reads with k instructions between them differ by k + 1 plus
# the penalty of the hazard between them.

#include "ctl_macros.inc"

# Fails with code unless the reads in t0 and t1 differ by cycles
        .macro  EXPECT_CYCLES cycles, code
        sub     t1, t1, t0
        EXPECT  t1, \cycles, \code
        .endm

        .text
        .globl  main
main:
        li      s0, DTCM_BASE + 0x200
        li      a5, TB_BASE
        li      a1, 0x1234
        sw      a1, 0(s0)
        sw      a1, TB_SCRATCH(a5)
        li      a2, 7
        li      a3, 3

# ============================================================================
# No hazard
# ============================================================================
        csrr    t0, mcycle
        addi    a4, a2, 1
        add     a4, a4, a4
        csrr    t1, mcycle
        EXPECT_CYCLES 3, 1

# ============================================================================
# Branches and jumps
# ============================================================================
        csrr    t0, mcycle
        beq     x0, x0, 1f
        addi    a4, a4, 1
1:      csrr    t1, mcycle
        EXPECT_CYCLES 4, 2

        csrr    t0, mcycle
        bne     x0, x0, 1f
1:      csrr    t1, mcycle
        EXPECT_CYCLES 2, 3

        csrr    t0, mcycle
        jal     x0, 1f
1:      csrr    t1, mcycle
        EXPECT_CYCLES 4, 4

        la      a6, 1f
        csrr    t0, mcycle
        jalr    x0, 0(a6)
1:      csrr    t1, mcycle
        EXPECT_CYCLES 4, 5

        # The link register of a jump is forwarded without a stall
        csrr    t0, mcycle
        jal     a7, 1f
1:      addi    a7, a7, 4
        csrr    t1, mcycle
        EXPECT_CYCLES 5, 6
        la      a6, 1b
        addi    a6, a6, 4
        EXPECT_EQ a7, a6, 7

# ============================================================================
# Load use, DTCM and register space
# ============================================================================
        csrr    t0, mcycle
        lw      a4, 0(s0)
        addi    a6, a4, 1
        csrr    t1, mcycle
        EXPECT_CYCLES 4, 8
        EXPECT  a6, 0x1235, 9

        csrr    t0, mcycle
        lw      a4, 0(s0)
        addi    a6, a2, 1
        csrr    t1, mcycle
        EXPECT_CYCLES 3, 10

        csrr    t0, mcycle
        lw      a4, 0(s0)
        addi    a6, a2, 1
        addi    a6, a4, 2
        csrr    t1, mcycle
        EXPECT_CYCLES 4, 11
        EXPECT  a6, 0x1236, 12

        # A register load holds its user 2 cycles, 1 with one instruction between
        csrr    t0, mcycle
        lw      a4, TB_SCRATCH(a5)
        addi    a6, a4, 1
        csrr    t1, mcycle
        EXPECT_CYCLES 5, 13
        EXPECT  a6, 0x1235, 14

        csrr    t0, mcycle
        lw      a4, TB_SCRATCH(a5)
        addi    a7, a2, 1
        addi    a6, a4, 2
        csrr    t1, mcycle
        EXPECT_CYCLES 5, 36
        EXPECT  a6, 0x1236, 37

        csrr    t0, mcycle
        lw      a4, TB_SCRATCH(a5)
        addi    a7, a2, 1
        addi    a7, a2, 2
        addi    a6, a4, 3
        csrr    t1, mcycle
        EXPECT_CYCLES 5, 38
        EXPECT  a6, 0x1237, 39

        # Store data and a branch operand wait for a load too
        csrr    t0, mcycle
        lw      a4, 0(s0)
        sw      a4, 4(s0)
        csrr    t1, mcycle
        EXPECT_CYCLES 4, 15
        lw      a6, 4(s0)
        EXPECT  a6, 0x1234, 16

        # A branch or JALR waits for a DTCM load as for a register load
        csrr    t0, mcycle
        lw      a4, 0(s0)
        beq     a4, x0, 1f
1:      csrr    t1, mcycle
        EXPECT_CYCLES 5, 17

        csrr    t0, mcycle
        lw      a4, 0(s0)
        addi    a6, a2, 1
        bne     a4, a4, 1f
1:      csrr    t1, mcycle
        EXPECT_CYCLES 5, 40

        csrr    t0, mcycle
        lw      a4, 0(s0)
        addi    a4, a2, 1
        beq     a4, x0, 1f
1:      csrr    t1, mcycle
        EXPECT_CYCLES 4, 41

        la      a6, 1f
        sw      a6, 12(s0)
        csrr    t0, mcycle
        lw      a7, 12(s0)
        jalr    x0, 0(a7)
1:      csrr    t1, mcycle
        EXPECT_CYCLES 7, 42

        la      a6, 1f
        sw      a6, 16(s0)
        csrr    t0, mcycle
        lw      a7, 16(s0)
        addi    a6, a2, 1
        jalr    x0, 0(a7)
        addi    a4, a4, 1
1:      csrr    t1, mcycle
        EXPECT_CYCLES 7, 43

        # A load into x0 creates no hazard
        csrr    t0, mcycle
        lw      x0, 0(s0)
        add     a6, x0, x0
        csrr    t1, mcycle
        EXPECT_CYCLES 3, 18

        # A load feeding the address of the next load
        sw      s0, 8(s0)
        csrr    t0, mcycle
        lw      a4, 8(s0)
        lw      a6, 0(a4)
        csrr    t1, mcycle
        EXPECT_CYCLES 4, 19
        EXPECT  a6, 0x1234, 20

# ============================================================================
# Multiply and divide
# ============================================================================
        csrr    t0, mcycle
        mul     a4, a2, a3
        add     a6, a4, a4
        csrr    t1, mcycle
        EXPECT_CYCLES 4, 21
        EXPECT  a6, 42, 22

        csrr    t0, mcycle
        mulh    a4, a2, a3
        add     a6, a2, a3
        csrr    t1, mcycle
        EXPECT_CYCLES 3, 23

        csrr    t0, mcycle
        mulhu   a4, a2, a3
        mul     a6, a4, a2
        csrr    t1, mcycle
        EXPECT_CYCLES 4, 24

        csrr    t0, mcycle
        div     a4, a2, a3
        csrr    t1, mcycle
        EXPECT_CYCLES 35, 25
        EXPECT  a4, 2, 26

        csrr    t0, mcycle
        remu    a4, a2, x0
        addi    a6, a4, 1
        csrr    t1, mcycle
        EXPECT_CYCLES 36, 27
        EXPECT  a6, 8, 28

        li      a6, 0x80000000
        li      a7, -1
        csrr    t0, mcycle
        div     a4, a6, a7
        csrr    t1, mcycle
        EXPECT_CYCLES 35, 29
        EXPECT_EQ a4, a6, 30

        csrr    t0, mcycle
        div     a4, a6, a7
        div     a4, a4, a3
        csrr    t1, mcycle
        EXPECT_CYCLES 69, 31

# ============================================================================
# CSR access
# ============================================================================
        csrr    t0, mcycle
        csrw    mscratch, a2
        csrr    a4, mscratch
        csrr    t1, mcycle
        EXPECT_CYCLES 3, 32
        EXPECT  a4, 7, 33

        # A CSR result is forwarded to the next instruction
        csrr    t0, mcycle
        csrr    a4, mscratch
        addi    a4, a4, 1
        csrr    t1, mcycle
        EXPECT_CYCLES 3, 34
        EXPECT  a4, 8, 35

        li      a0, 1
        ret
