# ============================================================================
# ctl_reset.S  Core reset in the middle of a program, host TCM accesses
# ============================================================================

# Run with +core_reset_at. The first run sets state and spins until the
# testbench resets the core. During the reset the host writes a marker and
# a byte-merged word into the DTCM, which the second run checks together
# with the reset values of the controller state.

#include "ctl_macros.inc"

        .equ    MARKER_ADDR,  DTCM_BASE + 0x1000
        .equ    MARKER_VALUE, 0x5EED0001

        .text
        .globl  main
main:
        li      a5, TB_BASE
        li      s0, MARKER_ADDR
        lw      a1, 0(s0)
        li      a2, MARKER_VALUE
        bne     a1, a2, first_run

# ============================================================================
# Second run
# ============================================================================
        lw      a1, 4(s0)
        EXPECT  a1, 0xA1B2EED4, 1
        csrr    a1, mscratch
        EXPECT  a1, 0, 2
        csrr    a1, mtvec
        EXPECT  a1, 0, 3
        csrr    a1, mstatus
        EXPECT  a1, 0x1800, 4
        csrr    a1, mie
        EXPECT  a1, 0, 5
        csrr    a1, lp0count
        EXPECT  a1, 0, 6
        csrr    a1, lp0end
        EXPECT  a1, 0, 7
        csrr    a1, minstreth
        EXPECT  a1, 0, 8
        csrr    a1, mcycle
        li      a2, 1000
        bltu    a1, a2, 1f
        li      a0, 9
        j       mbp_exit
1:      TB_READ a1, TB_ALU_PUSHES
        EXPECT  a1, 0, 10
        TB_READ a1, TB_ALU_START_EVERY
        EXPECT  a1, 1, 11
        li      a0, 1
        ret

# ============================================================================
# First run
# ============================================================================
first_run:
        la      a1, spin
        csrw    mtvec, a1
        li      a1, 0x77
        csrw    mscratch, a1
        li      a1, 0x30800
        csrw    mie, a1
        la      a1, spin
        csrw    lp0end, a1
        csrw    lp0start, a1
        li      a1, 100000
        csrw    lp0count, a1
        TB_WRITE TB_ALU_START_EVERY, 0
        li      a1, 64
        .insn   r 0x0b, 0, 2, x2, a1, x0
        .insn   r 0x0b, 0, 2, x2, a1, x0
spin:   addi    a2, a2, 1
        j       spin
