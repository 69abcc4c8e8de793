# ============================================================================
# top_core_reset.S  Core reset in the middle of a vector operation
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    SECOND_RUN,     2
        .equ    RESET_SIGNAL,   0x55

        .text
        .globl  main
main:
        li      t0, MBP_MBX_H2C_MSG(0)
        lw      t1, 0(t0)
        li      t2, SECOND_RUN
        beq     t1, t2, second_run

# First run: samples into banks 0 and 2, one short and one long operation
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_ALU

        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        li      a0, 64
        li      a1, 100
        VALU    OP_THR, LM_ONE
        WAIT_RETIRED 1

        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 4)
        li      a0, 4096
        VALU    OP_THR, LM_ONE

# The host resets the core once it sees the signal
        li      t0, MBP_MBX_C2H_MSG(2)
        li      t1, RESET_SIGNAL
        sw      t1, 0(t0)
1:      j       1b

# Second run: the ALU banks are free, the DMA bank and all contents are kept
second_run:
        li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 4
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 5
        li      t0, MBP_XBAR_OWN_TABLE
        lw      t1, 0(t0)
        EXPECT  t1, 0x00000300, 6

        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_B0, DESC0(0, 2, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 256
        li      a1, 3
        VALU    OP_SUB, LM_OPND
        WAIT_RETIRED 1

        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        j       mbp_exit
