# ============================================================================
# top_trig_reset_arm.S  Arming writes while the channel is held in reset
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    PRESET,         1000

# In reset the channel's next index is the DFE_COUNT just written. Trigger 2
# is armed before that write, triggers 0 and 1 after it, one sample before
# and at the preset. Trigger 1 starts on time on the first sample after the
# release and trigger 2 starts late on the same sample, as missed.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        li      a2, 2
        li      a0, 500
        la      a6, job_missed
        call    arm_write
        DFE_SETUP 0, 5, 0, DFE_BUFFER(0, 0, 12), 0, PRESET, 0, 0x1717, 19
        li      a2, 0
        li      a0, PRESET - 1
        la      a6, job_stale
        call    arm_write
        li      a2, 1
        li      a0, PRESET
        la      a6, job_first
        call    arm_write
        nop
        nop
        nop
        GETREG  a5, MBP_EVT_STALE
        GETREG  a5, MBP_EVT_ARMED
        DFE_RUN 0, 0
        wfi
        j       idle

        .balign 4
job_first:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_ARMED
        wfi
        j       idle

        .balign 4
job_missed:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_JOB_LATE
        GETREG  a5, MBP_EVT_MISSED
        GETREG  a5, MBP_EVT_ARMED
        li      a0, 1
        j       mbp_exit

job_stale:
        li      a0, 2
        j       mbp_exit

idle:
        wfi
        j       idle

# Arms trigger a2 on channel 0 at index a0 with entry a6
arm_write:
        slli    t0, a2, 4
        li      t1, MBP_EVT_TRIG_INDEX_LO(0)
        add     t0, t0, t1
        sw      a0, 0(t0)
        sw      zero, 4(t0)
        sw      a6, 8(t0)
        li      t1, 1
        sw      t1, -4(t0)
        ret

        DFE_LIBRARY
