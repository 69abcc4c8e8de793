# ============================================================================
# top_fe4_step.S  Ratio writes while running, alone and in lockstep
# ============================================================================

#include "top_fe4_plan.inc"

        .equ    COUNT_LO,       0x7FFFFF00
        .equ    COUNT_HI,       0x12

        .text
        .globl  main
main:
        OWN_BANKS MBP_OWN_CLAIM, 0, 3, 0, MBP_OWNER_FE
        SETUP_RUNS fe4_plan, 4
        SETREG  MBP_DFE_GROUP_MASK, 0x7
        GETREG  a3, MBP_DFE_GROUP_MASK
        GROUP_RELEASE 0xF

# Channel 3 crosses r = 1 on its own
        WAIT_OUTPUTS 0, COUNT_LO + 200
        READ_TIME 0
        READ_TIME 1
        READ_TIME 2
        WAIT_OUTPUTS 3, 150
        la      a0, channel_3
        li      a1, 1
        call    step_write
        READ_TIME 3

# Channels 0 to 2 cross r = 1 together, channel 3 stays outside the mask
        WAIT_OUTPUTS 0, COUNT_LO + 400
        la      a0, fe4_plan
        li      a1, 1
        call    group_step
        READ_TIME 0
        READ_TIME 3
        WAIT_OUTPUTS 0, COUNT_LO + 700
        READ_TIME 1
        la      a0, channel_3
        li      a1, 2
        call    step_write
        GETREG  a3, MBP_DFE_RS_STEP(3)
        WAIT_OUTPUTS 0, COUNT_LO + 900
        la      a0, fe4_plan
        li      a1, 2
        call    group_step
        READ_TIME 2
        GETREG  a3, MBP_DFE_RS_STEP(0)
        GETREG  a3, MBP_DFE_RS_STEP(3)

# Lockstep channels stop on equal counters
        WAIT_OUTPUTS 0, COUNT_LO + 1300
        GROUP_HALT 0xF
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a4, MBP_DFE_COUNT_LO(1)
        GETREG  a5, MBP_DFE_COUNT_LO(2)
        EXPECT_REG a3, a4, 3
        EXPECT_REG a3, a5, 4
        GETREG  a3, MBP_DFE_COUNT_LO(3)
        READ_TIME 0
        READ_TIME 3
        EXPECT_NO_OVERRUN 2
        li      a0, 1
        j       mbp_exit

# ============================================================================
# Helpers
# ============================================================================

# Writes step a1 of the entry at a0 to DFE_GROUP_STEP
group_step:
        slli    t1, a1, 2
        add     t1, t1, a0
        lw      t1, PLAN_STEP(t1)
        li      t0, MBP_DFE_GROUP_STEP
        sw      t1, 0(t0)
        ret

        PLAN_LIBRARY

# ============================================================================
# Runs
# ============================================================================

# Channels 0 to 2 take the same samples and share one bank pair
        .data
        .balign 4
        .globl  fe4_plan
fe4_plan:
        PLAN    0, 0, 24, DFE_BUFFER(0, 1, 10), 0x000, COUNT_LO, COUNT_HI, RUN_COUNT | RUN_RESAMPLE, 0x20000000, 3, 0x66666666, 0xC0000000, 0x33333333
        COEFS   -72, -44, 73, 275, 324, -112, -967, -1436, -376, 2651, 6620, 9449
        PLAN    1, 0, 24, DFE_BUFFER(0, 1, 10), 0x400, COUNT_LO, COUNT_HI, RUN_COUNT | RUN_RESAMPLE, 0x20000000, 3, 0x66666666, 0xC0000000, 0x33333333
        COEFS   -72, -44, 73, 275, 324, -112, -967, -1436, -376, 2651, 6620, 9449
        PLAN    2, 0, 24, DFE_BUFFER(0, 1, 10), 0x800, COUNT_LO, COUNT_HI, RUN_COUNT | RUN_RESAMPLE, 0x20000000, 3, 0x66666666, 0xC0000000, 0x33333333
        COEFS   -72, -44, 73, 275, 324, -112, -967, -1436, -376, 2651, 6620, 9449
channel_3:
        PLAN    3, 1, 40, DFE_BUFFER(2, 2, 11), 0, 0, 0, RUN_COUNT | RUN_RESAMPLE, 0xA0000000, 3, 0x70000000, 0x90000000, 0x20000000
        COEFS   -13, -39, -62, -68, -36, 49, 175, 287, 303, 149, -190, -629, -980, -1002, -488, 635, 2245, 4029, 5565, 6454
        .globl  fe4_plan_end
fe4_plan_end:
