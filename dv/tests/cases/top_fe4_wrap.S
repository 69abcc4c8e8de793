# ============================================================================
# top_fe4_wrap.S  Sample counters across 2^48 with the resampler on
# ============================================================================

#include "top_fe4_plan.inc"

# Channel 0 is held in reset for a few beat periods, so that refused beats
# mark the start of its second run in the antenna log
        .equ    RESET_HOLD,     16

        .text
        .globl  main
main:
        OWN_BANKS MBP_OWN_CLAIM, 0, 3, 0, MBP_OWNER_FE
        SETUP_RUNS fe4_plan, 4

# Trigger 2 is armed while channel 3 is still in reset on its preset
        li      a2, 2
        li      a3, 3
        li      a0, 5
        li      a1, 0
        la      a6, job_wrap
        call    arm_write
        GROUP_RELEASE 0xF

        li      a2, 0
        li      a3, 0
        li      a0, 0xFFFFFFF6
        li      a1, 0xFFFF
        la      a6, job_reset
        call    arm_write
        li      a2, 1
        li      a3, 0
        li      a0, 25
        li      a1, 0
        la      a6, job_end
        call    arm_write
        nop
        nop
        GETREG  a5, MBP_EVT_ARMED
        GETREG  a5, MBP_EVT_STALE
        j       idle

# ============================================================================
# Jobs
# ============================================================================

        .balign 4
job_wrap:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_DFE_COUNT_LO(3)
        GETREG  a5, MBP_DFE_COUNT_HI(3)
        READ_TIME 3
        GETREG  a5, MBP_DFE_COUNT_LO(1)
        GETREG  a5, MBP_DFE_COUNT_HI(1)
        j       idle

# The reset keeps the counter, so the next run goes on across the wrap
        .balign 4
job_reset:
        SETREG  MBP_DFE_CTRL(0), DFE_RESET
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_DFE_COUNT_HI(0)
        READ_TIME 0
        li      t2, RESET_HOLD
.Lhold:
        addi    t2, t2, -1
        bnez    t2, .Lhold
        SETREG  MBP_DFE_CTRL(0), DFE_ENABLE
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        j       idle

# Channel 1 must be past the wrap as well before the end
        .balign 4
job_end:
        GETREG  a5, MBP_EVT_JOB
        READ_TIME 0
        li      t0, MBP_DFE_COUNT_LO(1)
        li      t2, 40
.Lwait_wrap:
        lw      t1, 0(t0)
        blt     t1, t2, .Lwait_wrap
        GROUP_HALT 0xF
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_DFE_COUNT_HI(0)
        GETREG  a5, MBP_DFE_COUNT_LO(1)
        GETREG  a5, MBP_DFE_COUNT_HI(1)
        GETREG  a5, MBP_DFE_COUNT_LO(2)
        GETREG  a5, MBP_DFE_COUNT_HI(2)
        GETREG  a5, MBP_EVT_MISSED
        GETREG  a5, MBP_EVT_LATE
        EXPECT_NO_OVERRUN 2
        li      a0, 1
        j       mbp_exit

idle:
        wfi
        j       idle

        TRIGGER_LIBRARY
        PLAN_LIBRARY

# ============================================================================
# Runs
# ============================================================================

# Channel 2 runs with the resampler off and shares bank 3 with channel 3.
# The last entry is the second run of channel 0, which only a reset starts.
        .data
        .balign 4
        .globl  fe4_plan
fe4_plan:
        PLAN    0, 0, 24, DFE_BUFFER(0, 1, 8), 0, 0xFFFFFED4, 0xFFFF, RUN_COUNT | RUN_RESAMPLE, 0x60000000, 1, 0x40000000
        COEFS   -72, -44, 73, 275, 324, -112, -967, -1436, -376, 2651, 6620, 9449
        PLAN    1, 1, 40, DFE_BUFFER(2, 2, 9), 0x200, 0xFFFFFFCE, 0xFFFF, RUN_COUNT | RUN_RESAMPLE, 0x00000000, 1, 0xF0000000
        COEFS   -13, -39, -62, -68, -36, 49, 175, 287, 303, 149, -190, -629, -980, -1002, -488, 635, 2245, 4029, 5565, 6454
        PLAN    2, 2, 48, DFE_BUFFER(3, 3, 8), 0x100, 0xFFFFFFEC, 0xFFFF, RUN_COUNT, 0, 1, MBP_DFE_RS_STEP_UNITY
        COEFS   -34, 0, 44, 35, -45, -96, 0, 161, 126, -159, -319, 0, 479, 360, -437, -857, 0, 1278, 983, -1253, -2696, 0, 6556, 12256
        PLAN    3, 0, 16, DFE_BUFFER(3, 3, 8), 0x800, 0xFFFFFFFF, 0xFFFF, RUN_COUNT | RUN_RESAMPLE, 0xE0000000, 1, 0x00000000
        COEFS   -79, -136, 312, 654, -1244, -2280, 4501, 14655
        PLAN    0, 0, 24, DFE_BUFFER(0, 1, 8), 0, 0, 0, RUN_RESAMPLE, 0x60000000, 1, 0x40000000
        COEFS   -72, -44, 73, 275, 324, -112, -967, -1436, -376, 2651, 6620, 9449
        .globl  fe4_plan_end
fe4_plan_end:
