# ============================================================================
# top_fe4_guard_backlog.S  Interrupt guard as a shared bank's backlog drains
# ============================================================================

#include "top_fe4_guard.inc"

        .equ    HOLD,           18
        .equ    OFFSETS,        4

# Each round holds bank 0 for HOLD cycles, so the outputs of all four
# channels queue and drain lowest channel first, and channel 3's trigger
# sample is in its backlog or just behind it. The doorbell is swept from
# the hand-back on, for each trigger offset up to the last delay that still
# reaches the WFI before the trigger sample.

        .data
offsets:        .word   2, 7, 12, 17
limits:         .word   17, 28, 39, 69

        .text
        .globl  main
main:
        GUARD_SETUP
        li      a7, 0
.Loffset:
        slli    t1, a7, 2
        la      t0, offsets
        add     t0, t0, t1
        lw      s5, 0(t0)
        lw      s6, 16(t0)
        li      s1, 0
.Lsweep:
        call    start_round
        la      s4, .Lsweep_next
        call    arm_trigger
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_FE, MBP_OWNER_ALU
        .rept   HOLD
        nop
        .endr
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_ALU, MBP_OWNER_FE
        GUARD_RING
.Lsweep_next:
        addi    s1, s1, 1
        blt     s1, s6, .Lsweep
        addi    a7, a7, 1
        li      t0, OFFSETS
        blt     a7, t0, .Loffset
        GUARD_FINISH 153

        GUARD_LIBRARY
