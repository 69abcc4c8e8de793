# ============================================================================
# top_trig_guard_half.S  Interrupt guard with a trigger 2^47 from the index
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    GUARD,          2
        .equ    HALF,           0x8000

# Register use: s0 round, s3 interrupts taken, s5 DFE_COUNT. Channel 0 runs
# at decimation 8. Each round holds TRIG_STALE pending with trigger 3 one
# sample ahead, then moves that trigger to 2^47 (round 0) or 2^47 - 1
# (round 1) after the next index. At 2^47 the trigger counts as before the
# index and holds the interrupt until the next sample is stored, at
# 2^47 - 1 it is far ahead and releases it.

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s0, 0
        li      s3, 0
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 33, 3, DFE_BUFFER(0, 0, 12), 0, 0x100, 0, 0x1818, 19
        DFE_RUN 0, 3
        SETREG  MBP_EVT_GUARD, GUARD
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_TRIG_STALE
        li      t0, 1 << 11
        csrw    mie, t0
        li      t2, 0x108
        WAIT_COUNT 0, t2

round:
        GETREG  s5, MBP_DFE_COUNT_LO(0)
        li      t0, MBP_EVT_TRIG_INDEX_LO(3)
        addi    t1, s5, 1
        sw      t1, 0(t0)
        sw      zero, 4(t0)
        la      t1, job
        sw      t1, 8(t0)
        li      t1, 1
        sw      t1, -4(t0)
        li      t0, MBP_EVT_TRIG_INDEX_LO(15)
        addi    t1, s5, -1
        sw      t1, 0(t0)
        sw      zero, 4(t0)
        li      t1, 1
        sw      t1, -4(t0)
        csrsi   mstatus, 8
        GETREG  s5, MBP_DFE_COUNT_LO(0)
        sub     s5, s5, s0
        li      t0, MBP_EVT_TRIG_INDEX_LO(3)
        li      t2, HALF
        beqz    s0, 1f
        addi    t2, t2, -1
1:      sw      s5, 0(t0)
        sw      t2, 4(t0)
        li      t1, 100
2:      addi    t1, t1, -1
        bnez    t1, 2b
        GETREG  a5, MBP_EVT_ARMED
        li      t0, MBP_EVT_TRIG_CFG(3)
        sw      zero, 0(t0)
        csrci   mstatus, 8
        addi    s0, s0, 1
        li      t0, 2
        bltu    s0, t0, round

        mv      a0, s3
        EXPECT  a0, 2, 2
        li      a0, 1
        j       mbp_exit

job:
        li      a0, 3
        j       mbp_exit

        .balign 4
handler:
        li      t0, MBP_EVT_STALE
        li      t1, 1 << 15
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_TRIG_STALE
        sw      t1, 0(t0)
        addi    s3, s3, 1
        mret

        DFE_LIBRARY
