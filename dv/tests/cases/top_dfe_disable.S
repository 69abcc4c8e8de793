# ============================================================================
# top_dfe_disable.S  Disabled channels out of reset finish their samples
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    GUARD,          50
        .equ    HOLD,           3
        .equ    DISABLE_CYCLE,  2400

# Register use: s3 interrupts taken, s4 the continuation after an interrupt.
# The interrupt is TRIG_STALE, raised by arming trigger 15 for a sample
# already stored.

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s3, 0
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        DFE_SETUP 0, 16, 0, DFE_BUFFER(0, 0, 12), 0, 0, 0, 0x4141, 19
        DFE_SETUP 1, 40, 2, DFE_BUFFER(1, 1, 12), 0, 0x5000, 0, 0x4242, 19
        DFE_RUN 0, 0
        DFE_RUN 1, 2
        SETREG  MBP_EVT_GUARD, GUARD
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_TRIG_STALE
        li      t0, 1 << 11
        csrw    mie, t0
        csrsi   mstatus, 8

# Channel 0 is disabled while its outputs wait for bank 0, which the
# ALU cluster holds. The waiting outputs are stored after the hand-back and
# one of them fires trigger 1.
        li      t2, 40
        WAIT_COUNT 0, t2
        li      a2, 1
        li      a3, 0
        li      a4, 5
        la      a6, job_stored
        call    arm_at
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_FE, MBP_OWNER_ALU
        li      t1, HOLD
1:      addi    t1, t1, -1
        bnez    t1, 1b
        SETREG  MBP_DFE_CTRL(0), 0
        GETREG  a5, MBP_DFE_CTRL(0)
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_XBAR_WR_COUNT(0)
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_ALU, MBP_OWNER_FE
        wfi
        j       idle

        .balign 4
job_stored:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_JOB_LATE
        li      t1, 30
1:      addi    t1, t1, -1
        bnez    t1, 1b
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_XBAR_WR_COUNT(0)
        GETREG  a5, MBP_DFE_STATUS(0)

# Trigger 2, two samples ahead of the stopped channel 0, does not hold the
# interrupt, because the channel is not running
        li      a2, 2
        li      a4, 2
        la      a6, job_restart
        call    arm_at
        la      s4, case_3
        li      a2, 15
        li      a4, -1
        call    arm_at
        wfi
        j       idle

# Channel 1 at decimation 4 is disabled just after a burst, with
# inputs in its input FIFO and in the filter. No beat is offered in the
# cycle after the write.
case_3:
        GETREG  a5, MBP_EVT_ARMED
        li      t1, DISABLE_CYCLE
1:      csrr    t2, mcycle
        bltu    t2, t1, 1b
        SETREG  MBP_DFE_CTRL(1), DFE_DECIM(2)
        GETREG  a5, MBP_DFE_COUNT_LO(1)
        li      t1, 40
2:      addi    t1, t1, -1
        bnez    t1, 2b
        GETREG  a5, MBP_DFE_COUNT_LO(1)
        GETREG  a5, MBP_XBAR_WR_COUNT(1)
        GETREG  a5, MBP_DFE_STATUS(1)

# Both channels run again and trigger 2 fires on channel 0's second sample
        SETREG  MBP_DFE_CTRL(0), DFE_ENABLE
        SETREG  MBP_DFE_CTRL(1), DFE_ENABLE | DFE_DECIM(2)
        wfi
        j       idle

        .balign 4
job_restart:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_JOB_LATE
        GETREG  a5, MBP_DFE_COUNT_LO(1)
        addi    t2, a5, 12
        WAIT_COUNT 1, t2
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_XBAR_WR_COUNT(0)
        GETREG  a5, MBP_XBAR_WR_COUNT(1)
        mv      a0, s3
        EXPECT  a0, 1, 2
        li      a0, 1
        j       mbp_exit

idle:
        wfi
        j       idle

# The stale interrupt resumes at s4
        .balign 4
handler:
        li      t0, MBP_EVT_STALE
        li      t1, 1 << 15
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_TRIG_STALE
        sw      t1, 0(t0)
        addi    s3, s3, 1
        csrw    mepc, s4
        mret

        TRIGGER_LIBRARY

        DFE_LIBRARY
