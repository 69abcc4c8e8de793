# ============================================================================
# top_trig_guard_disable.S  Interrupt guard on a disabled channel
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    GUARD,          50
        .equ    HOLD,           3
        .equ    SETTLE,         20
        .equ    STALE_TRIGGER,  15

# Register use: s3 interrupts taken, s4 where the handler resumes, s5 and s6
# the stale arm. Channel 0 is disabled while its outputs wait for bank 0,
# which the ALU cluster holds, and trigger 1 is armed on the newest of them.
# The bank is handed back and TRIG_STALE raised by the next instruction, so
# the interrupt is pending while the waiting outputs are stored. The guard
# must hold it until the job has ended, and the job must start on time.

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s3, 0
        la      s4, wait_job
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 16, 0, DFE_BUFFER(0, 0, 12), 0, 0, 0, 0x5151, 19
        DFE_RUN 0, 0
        SETREG  MBP_EVT_GUARD, GUARD
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_TRIG_STALE
        SETREG  MBP_EVT_TRIG_INDEX_LO(STALE_TRIGGER), 0
        SETREG  MBP_EVT_TRIG_INDEX_HI(STALE_TRIGGER), 0
        li      t0, 1 << 11
        csrw    mie, t0
        csrsi   mstatus, 8

# Outputs pile up behind the held bank, and the channel stops taking beats
        li      t2, 40
        WAIT_COUNT 0, t2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_FE, MBP_OWNER_ALU
        li      t1, HOLD
1:      addi    t1, t1, -1
        bnez    t1, 1b
        SETREG  MBP_DFE_CTRL(0), 0
        li      t1, SETTLE
2:      addi    t1, t1, -1
        bnez    t1, 2b

# Trigger 1 on the last output that the filter completed
        li      a2, 1
        li      a3, 0
        li      a4, -1
        la      a6, job
        call    arm_at
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_EVT_ARMED

# Hand-back, stale arm and wait in consecutive instructions
        li      s5, MBP_EVT_TRIG_CFG(STALE_TRIGGER)
        li      s6, MBP_EVT_TRIG_ARM
        li      t0, MBP_XBAR_OWN_CMD
        li      t1, MBP_OWN_CMD(MBP_OWN_TRANSFER, 0, MBP_OWNER_ALU, MBP_OWNER_FE)
        sw      t1, 0(t0)
        sw      s6, 0(s5)
        wfi
        j       idle

wait_job:
        wfi
        j       idle

        .balign 4
job:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_JOB_LATE
        mv      a0, a5
        EXPECT  a0, 0, 2
        la      s4, done
        bnez    s3, done
        wfi
        j       idle

done:
        GETREG  a5, MBP_EVT_LATE
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_XBAR_WR_COUNT(0)
        mv      a0, s3
        EXPECT  a0, 1, 3
        li      a0, 1
        j       mbp_exit

idle:
        wfi
        j       idle

# Clears the stale bit and resumes at s4
        .balign 4
handler:
        li      t0, MBP_EVT_STALE
        li      t1, 1 << STALE_TRIGGER
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_TRIG_STALE
        sw      t1, 0(t0)
        addi    s3, s3, 1
        csrw    mepc, s4
        mret

        TRIGGER_LIBRARY

        DFE_LIBRARY
