# ============================================================================
# top_alu_stride.S  Despreading into a stride-4 store stream
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    ELEMENTS,       512
        .equ    RESULTS,        1024

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU

# The S stream allows one result a cycle, so the rate falls to 1/2 and the
# port is busy in every cycle of the operation
        li      t0, MBP_XBAR_WR_COUNT(1)
        sw      zero, 0(t0)
        VCFG    CFG_CODE, CODES(0, 1, 2, 3, 4, 5, 6, 7)
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 4)
        VCFG    CFG_POST, POST(4, 1)
        li      a0, ELEMENTS
        li      a1, 0
        VALU    OP_CORR, LM_ONE + CLR
        WAIT_RETIRED 1

        li      t0, MBP_XBAR_WR_COUNT(1)
        lw      t1, 0(t0)
        EXPECT  t1, RESULTS, 3
        li      t0, MBP_XBAR_RD_COUNT(0)
        lw      t1, 0(t0)
        EXPECT  t1, ELEMENTS, 4

# Results out
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        j       mbp_exit
