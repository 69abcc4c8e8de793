# ============================================================================
# top_dfe_reset.S  Channel resets in mid-stream beside a running channel
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    ROUNDS,         12
        .equ    BEAT_PHASE,     0

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        DFE_SETUP 0, 5, 0, DFE_BUFFER(0, 0, 12), 0, 0, 0, 0x31415, 18
        DFE_SETUP 1, 7, 0, DFE_BUFFER(1, 1, 12), 0, 0, 0, 0x27182, 18
        DFE_RUN 0, 0
        DFE_RUN 1, 0
        li      s0, 0
        li      s3, 100

# Channel 1 alone is reset and released with a new counter preset; channel
# 0 keeps running. The poll exit drifts against the beats, so the release
# write is placed from mcycle, k mod 6 + 1 cycles ahead of a beat in round k.
# BEAT_PHASE aligns mcycle with antenna 1's beats of the setup file.
.Lround:
        li      t0, MBP_DFE_COUNT_LO(1)
.Lwait:
        lw      t1, 0(t0)
        bltu    t1, s3, .Lwait
        SETREG  MBP_DFE_CTRL(1), DFE_RESET | DFE_ENABLE
        li      t1, 6
        csrr    t2, mcycle
        remu    t2, t2, t1
        remu    t3, s0, t1
        add     t2, t2, t3
        li      t3, BEAT_PHASE + 12
        sub     t2, t3, t2
        remu    t2, t2, t1
        slli    t2, t2, 2
        la      t0, .Lrelease
        sub     t0, t0, t2
        jr      t0
        nop
        nop
        nop
        nop
        nop
        nop
.Lrelease:
        slli    s3, s0, 12
        li      t0, MBP_DFE_COUNT_LO(1)
        sw      s3, 0(t0)
        li      t0, MBP_DFE_CTRL(1)
        li      t1, DFE_ENABLE
        sw      t1, 0(t0)
        addi    s3, s3, 60
        addi    s0, s0, 1
        li      t0, ROUNDS
        blt     s0, t0, .Lround

        li      t0, MBP_DFE_COUNT_LO(1)
.Lwait_last:
        lw      t1, 0(t0)
        bltu    t1, s3, .Lwait_last
        SETREG  MBP_DFE_CTRL(0), DFE_RESET
        SETREG  MBP_DFE_CTRL(1), DFE_RESET
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a3, MBP_DFE_COUNT_LO(1)
        GETREG  a3, MBP_DFE_STATUS(0)
        GETREG  a3, MBP_DFE_STATUS(1)
        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_WR_COUNT(1)
        li      a0, 1
        j       mbp_exit

        DFE_LIBRARY
