# ============================================================================
# top_fe4_shared_decim.S  Channels of different decimation on one bank
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    SAVE_LIST,      0x00001000
        .equ    FIRST_OUTPUTS,  140
        .equ    SEGMENTS,       8
        .equ    LOG2_INPUTS,    9
        .equ    REGION_WORDS,   960
        .equ    MARGIN,         3

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 5, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_ALU

# ============================================================================
# Decimation 1, 2, 4 and 8 on circular buffers in bank 0
# ============================================================================

# All four complete an output on every eighth input, so channel 3 then
# waits 3 cycles, and channel 2 waits 2 cycles on the inputs between.
        DFE_SETUP 0, 24, 0, DFE_BUFFER(0, 0, 10), 0, 0x3000, 0, 0x5a5a, 18
        DFE_SETUP 1, 40, 1, DFE_BUFFER(0, 0, 9), 1024, 0x3000, 0, 0x6b6b, 19
        DFE_SETUP 2, 64, 2, DFE_BUFFER(0, 0, 8), 1536, 0x3000, 0, 0x7c7c, 19
        DFE_SETUP 3, 55, 3, DFE_BUFFER(0, 0, 7), 1792, 0x3000, 0, 0x8d8d, 19
        GROUP_RELEASE 0xF
        li      t2, 0x3000 + FIRST_OUTPUTS
        WAIT_COUNT 3, t2
        GROUP_HALT 0xF
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a3, MBP_DFE_COUNT_LO(1)
        GETREG  a3, MBP_DFE_COUNT_LO(2)
        GETREG  a3, MBP_DFE_COUNT_LO(3)
        GETREG  a3, MBP_XBAR_WR_COUNT(0)

# ============================================================================
# Decimation 8, 4, 2 and 1 on a bank pair with hand-overs
# ============================================================================

# Segment lengths 64, 128, 256 and 512 make every segment span 512 inputs,
# so segment k of all four channels is in bank 4 + k mod 2 and complete
# once channel 3 has started MARGIN outputs of the next. Bases 896, 768,
# 512 and 0 pack the four segments into offsets 0 to 959.
        DFE_SETUP 0, 64, 3, DFE_BUFFER(4, 5, 6), 896, 0, 1, 0x1e1e, 19
        DFE_SETUP 1, 50, 2, DFE_BUFFER(4, 5, 7), 768, 0, 2, 0x2d2d, 19
        DFE_SETUP 2, 33, 1, DFE_BUFFER(4, 5, 8), 512, 0, 3, 0x3c3c, 19
        DFE_SETUP 3, 31, 0, DFE_BUFFER(4, 5, 9), 0, 0, 4, 0x4b4b, 18
        GROUP_RELEASE 0xF

        li      s0, 0
        li      s1, 0
        li      s2, MBP_DFE_COUNT_LO(3)
        li      s3, 0
        li      s7, REGION_WORDS

# Copies into bank 2 + k / 4 at 960 (k mod 4)
segment:
        ARCHIVE_SEGMENT 4, LOG2_INPUTS
        li      t0, SEGMENTS
        blt     s1, t0, segment

# Every channel has taken the same inputs, so channel 0 has started one
# output per eight of channel 3, rounded up
        GROUP_HALT 0xF
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a4, MBP_DFE_COUNT_LO(3)
        addi    a4, a4, 7
        srli    a4, a4, 3
        EXPECT_REG a3, a4, 3
        GETREG  a3, MBP_DFE_COUNT_HI(2)
        EXPECT  a3, 3, 4
        GETREG  a3, MBP_XBAR_WR_COUNT(4)
        GETREG  a3, MBP_XBAR_WR_COUNT(5)
        EXPECT_NO_OVERRUN 5

# Bank 0 and the archives out
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_FE, MBP_OWNER_DMA
        ARCHIVE_EXIT SAVE_LIST, 6

        DFE_LIBRARY
