# ============================================================================
# top_alu_ops.S  Every ALU element operation and stream mode
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            11

        .text
        .globl  main
main:
        mv      s0, ra

# Ownership table in the two cycles after a command
        li      t0, MBP_XBAR_OWN_CMD
        li      t1, MBP_OWN_CMD(MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA)
        li      t2, MBP_XBAR_OWN_TABLE
        sw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t4, 0(t2)
        lw      t5, 0(t2)

# Samples into banks 0 to 3
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2

        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU

# ADD with rotation 1, all streams at stride 1
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_B0, DESC0(0, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        li      a0, 64
        li      a1, 1
        VALU    OP_ADD, LM_OPND

# SUB with rotation 3 at rate 2
        VCFG    CFG_A0, DESC0(100, 0, LINEAR, 3)
        VCFG    CFG_B0, DESC0(7, 3, LINEAR, 2)
        VCFG    CFG_S0, DESC0(64, 1, LINEAR, 1)
        li      a0, 50
        li      a1, 3
        VALU    OP_SUB, LM_OPND

# MAX at rate 1 with a negative stride
        VCFG    CFG_A0, DESC0(512, 0, LINEAR, 4)
        VCFG    CFG_B0, DESC0(40, 3, LINEAR, -1)
        VCFG    CFG_S0, DESC0(128, 1, LINEAR, 1)
        li      a0, 33
        li      a1, 0
        VALU    OP_MAX, LM_OPND

# MIN on a bit-reversed A stream
        VCFG    CFG_A0, DESC0(1024, 0, BITREV, 0)
        VCFG    CFG_A1, DESC1_BITREV(5)
        VCFG    CFG_B0, DESC0(2000, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(200, 1, LINEAR, 1)
        li      a0, 32
        li      a1, 0
        VALU    OP_MIN, LM_OPND

# THR, threshold 1500 in the operand
        VCFG    CFG_A0, DESC0(300, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(256, 1, LINEAR, 1)
        li      a0, 40
        li      a1, 1500
        VALU    OP_THR, LM_ONE

# THR with a threshold above every sample
        VCFG    CFG_S0, DESC0(296, 1, LINEAR, 1)
        li      a0, 8
        li      a1, 0x1FFFF
        VALU    OP_THR, LM_ONE

# DESCR, length 2, code 0 is rotation 1
        VCFG    CFG_A0, DESC0(16, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(304, 1, LINEAR, 1)
        VCFG    CFG_CODE, CODES(1, 0, 0, 0, 0, 0, 0, 0)
        li      a0, 2
        li      a1, 0
        VALU    OP_DESCR, LM_ONE

# DESCR with the zero flag and then rotation 2 on full-scale samples
        VCFG    CFG_S0, DESC0(308, 1, LINEAR, 1)
        VCFG    CFG_CODE, CODES(4, 0, 0, 0, 0, 0, 0, 0)
        li      a0, 4
        VALU    OP_DESCR, LM_ONE
        VCFG    CFG_A0, DESC0(3000, 0, LINEAR, 5)
        VCFG    CFG_S0, DESC0(312, 1, LINEAR, 1)
        VCFG    CFG_CODE, CODES(2, 0, 0, 0, 0, 0, 0, 0)
        li      a0, 60
        VALU    OP_DESCR, LM_ONE

# ADD across the circular buffer 1000 to 1063, wrapping after 24 elements
        VCFG    CFG_A0, DESC0(1040, 0, CIRC, 1)
        VCFG    CFG_A1, DESC1_CIRC(1000, 64)
        VCFG    CFG_B0, DESC0(0, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(400, 1, LINEAR, 1)
        li      a0, 100
        li      a1, 2
        VALU    OP_ADD, LM_OPND

# ADD of full length into bank 2
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_B0, DESC0(0, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 4096
        li      a1, 0
        VALU    OP_ADD, LM_OPND

# Results out
        WAIT_RETIRED OPS
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3

        li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS, 4

# Bank sample counters, compared through the trace
        li      t0, MBP_XBAR_RD_COUNT(0)
        lw      t1, 0(t0)
        lw      t2, 4(t0)
        lw      t3, 8(t0)
        lw      t4, 12(t0)
        lw      t5, 16(t0)
        lw      t6, 20(t0)
        lw      a2, 24(t0)
        lw      a3, 28(t0)
        li      t1, 1000
        sw      t1, 0(t0)
        lw      t2, 0(t0)
        li      a0, 1
        mv      ra, s0
        ret
