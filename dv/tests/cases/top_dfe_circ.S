# ============================================================================
# top_dfe_circ.S  Correlations over a live circular front-end buffer
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    SAVE_LIST,      0x00001000
        .equ    START_INDEX,    0x10000000
        .equ    ROUNDS,         6
        .equ    LENGTH,         200
        .equ    BACK,           210

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_ALU

# One bank named twice: a circular buffer of 256 samples at offset 0x100
        DFE_SETUP 0, 16, 3, DFE_BUFFER(0, 0, 8), 0x100, START_INDEX, 0, 0x5a5a5a5, 19
        DFE_RUN 0, 3

        VCFG    CFG_A1, DESC1_CIRC(0x100, 256)
        VCFG    CFG_POST, POST(8, 3)
        VCFG    CFG_CODE, CODES(0, 1, 2, 3, 4, 5, 7, 1)
        li      s0, 0
        li      s1, 0
        li      s3, START_INDEX + 256

# Each round waits for 40 more outputs, borrows the bank and correlates the
# 200 samples before the newest ones, so most rounds wrap in mid-vector
.Lround:
        li      t0, MBP_DFE_COUNT_LO(0)
.Lwait:
        lw      s2, 0(t0)
        bltu    s2, s3, .Lwait
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_FE, MBP_OWNER_ALU
        addi    t1, s2, -BACK
        andi    t1, t1, 255
        addi    t1, t1, 0x100
        li      t0, (CIRC << 16) | (1 << 18)
        or      t1, t1, t0
        .insn r 0x0b, 1, CFG_A0, x0, t1, x0
        li      t0, 200
        mul     t1, s0, t0
        li      t0, (2 << 12) | (1 << 18)
        or      t1, t1, t0
        .insn r 0x0b, 1, CFG_S0, x0, t1, x0
        li      a0, LENGTH
        li      a1, 0
        VALU    OP_CORR, LM_ONE | CLR
        addi    s1, s1, 1
        li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
.Lwait_corr:
        lw      t1, 0(t0)
        bltu    t1, s1, .Lwait_corr
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_ALU, MBP_OWNER_FE
        addi    s3, s3, 40
        addi    s0, s0, 1
        li      t0, ROUNDS
        blt     s0, t0, .Lround

# No overrun while the bank was borrowed
        SETREG  MBP_DFE_CTRL(0), DFE_RESET
        GETREG  a3, MBP_DFE_STATUS(0)
        EXPECT  a3, 0, 2
        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_RD_COUNT(0)

        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        j       mbp_exit

        DFE_LIBRARY
