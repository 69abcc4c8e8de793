# ============================================================================
# top_fe4_resamp.S  Resampler ratios, tones and decimation on four channels
# ============================================================================

#include "top_fe4_plan.inc"

        .equ    FIRST_OUTPUTS,  1400
        .equ    SECOND_OUTPUTS, 1000

# Ratios of 0.8 and 0.9 filter outputs per output
        .equ    STEP_0_8,       0x4CCCCCCD
        .equ    STEP_0_9,       0x66666666

# Around 1, at 1/2 and near 3/2
        .equ    STEP_BELOW_1,   0x7FFFFF00
        .equ    STEP_ABOVE_1,   0x80000100
        .equ    STEP_HALF,      0x00000000
        .equ    STEP_NEAR_3_2,  0xFFFFF000

        .text
        .globl  main
main:
        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_FE

# First run: tones at 0.05 and 0.1, r = 1 with a fractional tau(0), decimation 8
        SETUP_RUNS first_runs, 4
        READ_TIME 0
        READ_TIME 2
        GROUP_RELEASE 0xF

        WAIT_OUTPUTS 0, 0x1000 + 300
        READ_TIME 0
        READ_TIME 1
        READ_TIME 2
        READ_TIME 3
        WAIT_OUTPUTS 0, 0x1000 + 700
        READ_TIME 3
        READ_TIME 2
        GETREG  a3, MBP_DFE_COUNT_LO(3)
        WAIT_OUTPUTS 0, 0x1000 + FIRST_OUTPUTS
        GROUP_HALT 0xF
        EXPECT_NO_OVERRUN 2
        READ_TIME 0
        READ_TIME 3

# Second run: r just below and just above 1, r = 1/2 and r near 3/2
        GETREG  s2, MBP_DFE_COUNT_LO(0)
        SETUP_RUNS second_runs, 4
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a3, MBP_DFE_COUNT_LO(2)
        GETREG  a3, MBP_DFE_COUNT_HI(2)
        GROUP_RELEASE 0xF

        li      t0, 400
        add     t2, s2, t0
        WAIT_COUNT 0, t2
        READ_TIME 1
        READ_TIME 2
        READ_TIME 3
        li      t0, SECOND_OUTPUTS
        add     t2, s2, t0
        WAIT_COUNT 0, t2
        GROUP_HALT 0xF
        EXPECT_NO_OVERRUN 2
        GETREG  a3, MBP_DFE_COUNT_LO(2)
        GETREG  a3, MBP_DFE_COUNT_HI(2)
        GETREG  a3, MBP_DFE_COUNT_LO(3)
        GETREG  a3, MBP_DFE_COUNT_HI(3)
        li      a0, 1
        j       mbp_exit

        PLAN_LIBRARY

# ============================================================================
# Runs
# ============================================================================

        .data
        .balign 4
        .globl  fe4_plan
fe4_plan:
first_runs:
        PLAN    0, 0, 24, DFE_BUFFER(0, 0, 11), 0, 0x1000, 0, RUN_COUNT | RUN_RESAMPLE, 0x12345678, 1, STEP_0_8
        COEFS   -72, -44, 73, 275, 324, -112, -967, -1436, -376, 2651, 6620, 9449
        PLAN    1, 0, 24, DFE_BUFFER(1, 1, 11), 0, 0x1000, 0, RUN_COUNT | RUN_RESAMPLE, 0x12345678, 1, STEP_0_8
        COEFS   -72, -44, 73, 275, 324, -112, -967, -1436, -376, 2651, 6620, 9449
        PLAN    2, 1, 48, DFE_BUFFER(2, 2, 11), 0, 0x2000, 0, RUN_COUNT | RUN_RESAMPLE, 0xC0000001, 1, MBP_DFE_RS_STEP_UNITY
        COEFS   -34, 0, 44, 35, -45, -96, 0, 161, 126, -159, -319, 0, 479, 360, -437, -857, 0, 1278, 983, -1253, -2696, 0, 6556, 12256
        PLAN    3, 3, 64, DFE_BUFFER(3, 3, 11), 0, 0x3000, 0, RUN_COUNT | RUN_RESAMPLE, 0x80000000, 1, STEP_0_9
        COEFS   -17, -25, -31, -36, -36, -29, -12, 15, 52, 95, 137, 167, 175, 150, 85, -20, -158, -314, -463, -574, -616, -559, -379, -65, 378, 930, 1554, 2200, 2813, 3336, 3716, 3916

# Channels 0 and 1 go on from their counters, 2 and 3 cross bit 32
second_runs:
        PLAN    0, 0, 31, DFE_BUFFER(4, 4, 10), 0x800, 0, 0, RUN_RESAMPLE, 0x00000000, 1, STEP_BELOW_1
        COEFS   0, -64, -57, 86, 210, 0, -439, -378, 516, 1130, 0, -2107, -1868, 2949, 9839, 13132
        PLAN    1, 0, 16, DFE_BUFFER(5, 5, 10), 0x400, 0, 0, RUN_RESAMPLE, 0xFFFFFFFF, 1, STEP_ABOVE_1
        COEFS   -79, -136, 312, 654, -1244, -2280, 4501, 14655
        PLAN    2, 0, 24, DFE_BUFFER(6, 6, 10), 0, 0xFFFFFC00, 1, RUN_COUNT | RUN_RESAMPLE, 0x40000000, 1, STEP_HALF
        COEFS   -72, -44, 73, 275, 324, -112, -967, -1436, -376, 2651, 6620, 9449
        PLAN    3, 1, 40, DFE_BUFFER(7, 7, 10), 0xC00, 0xFFFFFF00, 1, RUN_COUNT | RUN_RESAMPLE, 0x08000000, 1, STEP_NEAR_3_2
        COEFS   -13, -39, -62, -68, -36, 49, 175, 287, 303, 149, -190, -629, -980, -1002, -488, 635, 2245, 4029, 5565, 6454
        .globl  fe4_plan_end
fe4_plan_end:
