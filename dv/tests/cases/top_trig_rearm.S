# ============================================================================
# top_trig_rearm.S  Triggers armed again while their start is pending
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    HOLD,           120

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 7, 0, DFE_BUFFER(0, 0, 12), 0, 0x1000, 0, 0x3131, 19
        DFE_RUN 0, 0
        li      a3, 0

# Trigger 3 fires while the controller is busy, and is armed again
# with a new entry for an index that is stored while its start is still
# pending. It must not fire on it, and fires as missed on the first sample
# after the start. The pending start keeps the entry captured at the fire.
        li      a2, 3
        li      a4, 10
        la      a6, job_first
        call    arm_at
        li      a5, 1 << 3
        call    wait_fire
        li      a4, 2
        la      a6, job_second
        call    arm_at
        call    hold
        GETREG  s2, MBP_EVT_ARMED
        GETREG  s2, MBP_EVT_MISSED
        wfi
        j       idle

        .balign 4
job_first:
        GETREG  s2, MBP_EVT_JOB
        GETREG  s2, MBP_EVT_JOB_LATE
        GETREG  s2, MBP_EVT_LATE
        GETREG  s2, MBP_EVT_ARMED
        wfi
        j       idle

        .balign 4
job_second:
        GETREG  s2, MBP_EVT_JOB
        GETREG  s2, MBP_EVT_JOB_LATE
        GETREG  s2, MBP_EVT_MISSED
        GETREG  s2, MBP_EVT_ARMED
        li      t0, MBP_EVT_MISSED
        li      t1, 0xFFFF
        sw      t1, 0(t0)
        li      t0, MBP_EVT_LATE
        sw      t1, 0(t0)

# Trigger 5 is armed again for an index stored after its pending start
# is taken. The next fire is on its own index and on time.
        li      a2, 5
        li      a4, 8
        la      a6, job_third
        call    arm_at
        li      a5, 1 << 5
        call    wait_fire
        li      a4, 60
        la      a6, job_fourth
        call    arm_at
        wfi
        j       idle

        .balign 4
job_third:
        GETREG  s2, MBP_EVT_JOB
        GETREG  s2, MBP_EVT_JOB_LATE
        GETREG  s2, MBP_EVT_ARMED
        wfi
        j       idle

        .balign 4
job_fourth:
        GETREG  s2, MBP_EVT_JOB
        GETREG  s2, MBP_EVT_JOB_LATE
        GETREG  s2, MBP_EVT_MISSED
        GETREG  s2, MBP_EVT_LATE

# Trigger 9 is armed again for an index already stored while its start
# is pending, which is stale, and then disarmed. Neither write cancels the
# pending start.
        li      a2, 9
        li      a4, 6
        la      a6, job_fifth
        call    arm_at
        li      a5, 1 << 9
        call    wait_fire
        li      a4, -2
        la      a6, job_second
        call    arm_at
        nop
        nop
        GETREG  s2, MBP_EVT_STALE
        GETREG  s2, MBP_EVT_ARMED
        li      t0, MBP_EVT_TRIG_CFG(9)
        sw      zero, 0(t0)
        call    hold
        wfi
        j       idle

        .balign 4
job_fifth:
        GETREG  s2, MBP_EVT_JOB
        GETREG  s2, MBP_EVT_JOB_LATE
        GETREG  s2, MBP_EVT_ARMED
        GETREG  s2, MBP_EVT_STALE
        GETREG  s2, MBP_EVT_LATE
        GETREG  s2, MBP_EVT_IRQ_STATUS
        li      a0, 1
        j       mbp_exit

idle:
        wfi
        j       idle

# ============================================================================
# Helpers
# ============================================================================

# Polls EVT_ARMED until the bits of a5 read 0
wait_fire:
        li      t0, MBP_EVT_ARMED
1:      lw      t1, 0(t0)
        and     t1, t1, a5
        bnez    t1, 1b
        ret

# Busy for HOLD turns, so several samples are stored
hold:
        li      t1, HOLD
1:      addi    t1, t1, -1
        bnez    t1, 1b
        ret

        TRIGGER_LIBRARY

        DFE_LIBRARY
