# ============================================================================
# top_fe4_shared.S  Four channels in lockstep on one bank pair
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    SAVE_LIST,      0x00001000
        .equ    SEGMENTS,       8
        .equ    LOG2_LENGTH,    8
        .equ    SEGMENT_WORDS,  1024
        .equ    MARGIN,         3
        .equ    COUNT_HI,       0x12

# Register use: s0 ALU operations pushed, s1 segment, s2 DFE_COUNT_LO of
# channel 3, s3 archive offset, s7 words of a copy. Segment k of every channel holds the outputs 256k to 256k+255
# in bank k mod 2, at the channel's base 256ch, so one copy of offsets 0 to
# 1023 takes the segment of all four channels.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_ALU

# Equal counters, one bank pair, bases 256 apart
        DFE_SETUP 0, 32, 0, DFE_BUFFER(0, 1, LOG2_LENGTH), 0, 0, COUNT_HI, 0x1357, 18
        DFE_SETUP 1, 21, 0, DFE_BUFFER(0, 1, LOG2_LENGTH), 256, 0, COUNT_HI, 0x2468, 18
        DFE_SETUP 2, 12, 0, DFE_BUFFER(0, 1, LOG2_LENGTH), 512, 0, COUNT_HI, 0x369c, 18
        DFE_SETUP 3, 7, 0, DFE_BUFFER(0, 1, LOG2_LENGTH), 768, 0, COUNT_HI, 0x48ad, 18
        GROUP_RELEASE 0xF

        li      s0, 0
        li      s1, 0
        li      s2, MBP_DFE_COUNT_LO(3)
        li      s3, 0
        li      s7, SEGMENT_WORDS

# Segment k is complete once channel 3 has started MARGIN outputs of k+1,
# and its copy goes into bank 2 + k / 4 at 1024 (k mod 4)
segment:
        ARCHIVE_SEGMENT 0, LOG2_LENGTH
        li      t0, SEGMENTS
        blt     s1, t0, segment

# Stop in one write, then counters, write counts and overrun flags
        GROUP_HALT 0xF
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a4, MBP_DFE_COUNT_LO(3)
        EXPECT_REG a3, a4, 2
        GETREG  a3, MBP_DFE_COUNT_HI(1)
        EXPECT  a3, COUNT_HI, 3
        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_WR_COUNT(1)
        EXPECT_NO_OVERRUN 4

# Archives out
        ARCHIVE_EXIT SAVE_LIST, 5

        DFE_LIBRARY
