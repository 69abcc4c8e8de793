# ============================================================================
# top_trig_guard_decim.S  Interrupt guard at decimation 4 and 8
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    ROUNDS,         24
        .equ    GUARD,          3
        .equ    AHEAD_4,        8
        .equ    AHEAD_8,        5
        .equ    STALE_TRIGGER,  15
        .equ    DELAY,          4

# Register use: s0 round, s3 interrupts taken, s4 where the handler resumes,
# s6 channel of the round. Each round arms a trigger a few samples ahead
# (AHEAD_4 at decimation 4, AHEAD_8 at 8), waits a swept time and raises
# TRIG_STALE with a stale arm just before its WFI. The interrupt is taken in the wait while the trigger is more than
# GUARD samples ahead, and otherwise after the job.

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s0, 0
        li      s3, 0
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        DFE_SETUP 0, 33, 2, DFE_BUFFER(0, 0, 12), 0, 0, 0, 0x8181, 19
        DFE_SETUP 1, 64, 3, DFE_BUFFER(1, 1, 12), 0, 0x7000, 0, 0x8282, 20
        DFE_RUN 0, 2
        DFE_RUN 1, 3
        SETREG  MBP_EVT_GUARD, GUARD
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_TRIG_STALE
        li      t0, 1 << 11
        csrw    mie, t0
        csrsi   mstatus, 8
        li      t2, 4
        WAIT_COUNT 0, t2

round:
        andi    a2, s0, 7
        andi    s6, s0, 1
        mv      a3, s6
        li      a4, AHEAD_4
        beqz    s6, 2f
        li      a4, AHEAD_8
2:      la      a6, job
        call    arm_at
        srli    t1, s0, 1
        addi    t1, t1, DELAY
1:      addi    t1, t1, -1
        bnez    t1, 1b
        la      s4, wait_job
        li      a2, STALE_TRIGGER
        li      a4, -1
        call    arm_at
        wfi
        j       idle

wait_job:
        wfi
        j       idle

# A job whose round's interrupt was held waits for it, so the interrupt is
# taken in that wait once the job has ended
        .balign 4
job:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_JOB_LATE
        addi    s0, s0, 1
        beq     s3, s0, next
        la      s4, next
        wfi
        j       idle

next:
        li      t0, ROUNDS
        bltu    s0, t0, round
        GETREG  a5, MBP_EVT_LATE
        GETREG  a5, MBP_EVT_MISSED
        mv      a0, s3
        EXPECT  a0, ROUNDS, 2
        li      a0, 1
        j       mbp_exit

idle:
        wfi
        j       idle

# Clears the stale bits and resumes at s4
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
