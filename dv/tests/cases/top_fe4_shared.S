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

#define GROUP_START     (0xF | MBP_DFE_GROUP_ENABLE | MBP_DFE_GROUP_WR_ENABLE | MBP_DFE_GROUP_WR_RESET)
#define GROUP_STOP      (0xF | MBP_DFE_GROUP_RESET | MBP_DFE_GROUP_WR_ENABLE | MBP_DFE_GROUP_WR_RESET)

# Register use: s0 ALU operations pushed, s1 segment, s2 DFE_COUNT_LO of
# channel 3. Segment k of every channel holds the outputs 256k to 256k+255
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
        SETREG  MBP_DFE_GROUP_CTRL, GROUP_START

        li      s0, 0
        li      s1, 0
        li      s2, MBP_DFE_COUNT_LO(3)

# Segment k is complete once channel 3 has started MARGIN outputs of k+1
segment:
        addi    a4, s1, 1
        slli    a4, a4, LOG2_LENGTH
        addi    a4, a4, MARGIN
.Lwait_done:
        lw      t1, 0(s2)
        bltu    t1, a4, .Lwait_done
        andi    a5, s1, 1
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_FE, MBP_OWNER_ALU

# Copy with THR at threshold 0 into bank 2 + k / 4 at 1024 (k mod 4)
        slli    t1, a5, 12
        li      t0, 1 << 18
        or      t1, t1, t0
        .insn r 0x0b, 1, CFG_A0, x0, t1, x0
        srli    t2, s1, 2
        addi    t2, t2, 2
        slli    t2, t2, 12
        andi    t1, s1, 3
        slli    t1, t1, 10
        or      t1, t1, t2
        li      t0, 1 << 18
        or      t1, t1, t0
        .insn r 0x0b, 1, CFG_S0, x0, t1, x0
        li      a0, SEGMENT_WORDS
        li      a1, 0
        VALU    OP_THR, LM_ONE
        addi    s0, s0, 1
        li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
.Lwait_copy:
        lw      t1, 0(t0)
        bltu    t1, s0, .Lwait_copy
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_ALU, MBP_OWNER_FE
        addi    s1, s1, 1
        li      t0, SEGMENTS
        blt     s1, t0, segment

# Stop in one write, then counters, write counts and overrun flags
        SETREG  MBP_DFE_GROUP_CTRL, GROUP_STOP
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a4, MBP_DFE_COUNT_LO(3)
        EXPECT_REG a3, a4, 2
        GETREG  a3, MBP_DFE_COUNT_HI(1)
        EXPECT  a3, COUNT_HI, 3
        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_WR_COUNT(1)
        GETREG  a3, MBP_DFE_STATUS(0)
        GETREG  a4, MBP_DFE_STATUS(1)
        or      a3, a3, a4
        GETREG  a4, MBP_DFE_STATUS(2)
        or      a3, a3, a4
        GETREG  a4, MBP_DFE_STATUS(3)
        or      a3, a3, a4
        EXPECT  a3, 0, 4

# Archives out
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        j       mbp_exit

        DFE_LIBRARY
