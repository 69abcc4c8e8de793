# ============================================================================
# top_alu_corr.S  Correlation, dumps and accumulator saturation
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    FULL_SCALE_OPS, 66

        .text
        .globl  main
main:
        mv      s0, ra

# Samples into banks 0 to 4
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_ALU

        VCFG    CFG_CODE, CODES(0, 1, 2, 3, 4, 7, 3, 1)
        li      a1, 0

# One stream, dump periods 4, 8 and 16
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 2)
        li      a0, 64
        VALU    OP_CORR, LM_ONE + CLR
        VCFG    CFG_S0, DESC0(128, 1, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 3)
        li      a0, 128
        VALU    OP_CORR, LM_ONE + CLR
        VCFG    CFG_S0, DESC0(256, 1, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 4)
        li      a0, 256
        VALU    OP_CORR, LM_ONE + CLR

# Two streams, dump periods 4, 8 and 16
        VCFG    CFG_B0, DESC0(0, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(512, 1, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 2)
        li      a0, 64
        VALU    OP_CORR, LM_TWO + CLR
        VCFG    CFG_S0, DESC0(1024, 1, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 3)
        li      a0, 128
        VALU    OP_CORR, LM_TWO + CLR
        VCFG    CFG_S0, DESC0(1536, 1, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 0)
        li      a0, 256
        VALU    OP_CORR, LM_TWO + CLR

# Dump of a period not reached stays in the accumulators until the next dump
        VCFG    CFG_S0, DESC0(2048, 1, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 0)
        li      a0, 6
        VALU    OP_CORR, LM_ONE + CLR
        VCFG    CFG_POST, POST(4, 1)
        li      a0, 4
        VALU    OP_CORR, LM_ONE

# Two-element dump followed at once by a store operation on the same port
        VCFG    CFG_S0, DESC0(2064, 1, LINEAR, 1)
        VCFG    CFG_POST, POST(2, 0)
        li      a0, 2
        VALU    OP_CORR, LM_ONE + CLR
        VCFG    CFG_S0, DESC0(2072, 1, LINEAR, 1)
        li      a0, 8
        VALU    OP_THR, LM_ONE

# Broadcast, period 64, into bank 2, and a stride 2 store stream
        VCFG    CFG_A0, DESC0(100, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 6)
        li      a0, 300
        VALU    OP_CORR, LM_BCAST + CLR
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1024, 2, LINEAR, 2)
        VCFG    CFG_POST, POST(8, 2)
        li      a0, 64
        VALU    OP_CORR, LM_ONE + CLR

# Accumulator saturation across instructions on full-scale samples
        VCFG    CFG_A0, DESC0(0, 4, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 0)
        li      a0, 4096
        VALU    OP_CORR, LM_ONE + CLR
        li      s2, FULL_SCALE_OPS - 1
1:      VALU    OP_CORR, LM_ONE
        addi    s2, s2, -1
        bnez    s2, 1b
        VCFG    CFG_S0, DESC0(2048, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 31)
        li      a0, 4
        VALU    OP_CORR, LM_ONE

# Results out
        WAIT_RETIRED 12 + FULL_SCALE_OPS + 1
        li      t0, MBP_VSEQ_ACC_OVF(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0xCF, 5
        li      t1, 0x0F
        sw      t1, 0(t0)
        lw      t1, 0(t0)
        EXPECT  t1, 0xC0, 6

        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
