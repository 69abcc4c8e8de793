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

#define GROUP_START     (0xF | MBP_DFE_GROUP_ENABLE | MBP_DFE_GROUP_WR_ENABLE | MBP_DFE_GROUP_WR_RESET)
#define GROUP_STOP      (0xF | MBP_DFE_GROUP_RESET | MBP_DFE_GROUP_WR_ENABLE | MBP_DFE_GROUP_WR_RESET)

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
        SETREG  MBP_DFE_GROUP_CTRL, GROUP_START
        li      t2, 0x3000 + FIRST_OUTPUTS
        WAIT_COUNT 3, t2
        SETREG  MBP_DFE_GROUP_CTRL, GROUP_STOP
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
        SETREG  MBP_DFE_GROUP_CTRL, GROUP_START

        li      s0, 0
        li      s1, 0
        li      s2, MBP_DFE_COUNT_LO(3)
        li      s3, 0
segment:
        addi    a4, s1, 1
        slli    a4, a4, LOG2_INPUTS
        addi    a4, a4, MARGIN
.Lwait_done:
        lw      t1, 0(s2)
        bltu    t1, a4, .Lwait_done
        andi    a5, s1, 1
        addi    a5, a5, 4
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_FE, MBP_OWNER_ALU

# Copy into bank 2 + k / 4 at 960 (k mod 4), s3 the archive offset
        slli    t1, a5, 12
        li      t0, 1 << 18
        or      t1, t1, t0
        .insn r 0x0b, 1, CFG_A0, x0, t1, x0
        srli    t2, s1, 2
        addi    t2, t2, 2
        slli    t2, t2, 12
        or      t1, s3, t2
        li      t0, 1 << 18
        or      t1, t1, t0
        .insn r 0x0b, 1, CFG_S0, x0, t1, x0
        li      a0, REGION_WORDS
        li      a1, 0
        VALU    OP_THR, LM_ONE
        addi    s0, s0, 1
        addi    s3, s3, REGION_WORDS
        andi    t1, s1, 3
        li      t0, 3
        bne     t1, t0, 1f
        li      s3, 0
1:      li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
.Lwait_copy:
        lw      t1, 0(t0)
        bltu    t1, s0, .Lwait_copy
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_ALU, MBP_OWNER_FE
        addi    s1, s1, 1
        li      t0, SEGMENTS
        blt     s1, t0, segment

# Every channel has taken the same inputs, so channel 0 has started one
# output per eight of channel 3, rounded up
        SETREG  MBP_DFE_GROUP_CTRL, GROUP_STOP
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a4, MBP_DFE_COUNT_LO(3)
        addi    a4, a4, 7
        srli    a4, a4, 3
        EXPECT_REG a3, a4, 3
        GETREG  a3, MBP_DFE_COUNT_HI(2)
        EXPECT  a3, 3, 4
        GETREG  a3, MBP_XBAR_WR_COUNT(4)
        GETREG  a3, MBP_XBAR_WR_COUNT(5)
        GETREG  a3, MBP_DFE_STATUS(0)
        GETREG  a4, MBP_DFE_STATUS(1)
        or      a3, a3, a4
        GETREG  a4, MBP_DFE_STATUS(2)
        or      a3, a3, a4
        GETREG  a4, MBP_DFE_STATUS(3)
        or      a3, a3, a4
        EXPECT  a3, 0, 5

# Bank 0 and the archives out
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_FE, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 6
        li      a0, 1
        j       mbp_exit

        DFE_LIBRARY
