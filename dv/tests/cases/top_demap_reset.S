# ============================================================================
# top_demap_reset.S  Core reset in the middle of a DEMAP
# ============================================================================

#include "top_macros.inc"

        .equ    MOP_DEMAP,      MBP_MAC_DEMAP
        .equ    CFG_DSCALE,     MBP_VCFG_DEMAP_SCALE
        .equ    CFG_DWEIGHT,    MBP_VCFG_DEMAP_WEIGHT
        .equ    BPSK,           MBP_DEMAP_BPSK
        .equ    QPSK,           MBP_DEMAP_QPSK
        .equ    QAM16,          MBP_DEMAP_QAM16
        .equ    QAM64,          MBP_DEMAP_QAM64
        .equ    WCONST,         MBP_DEMAP_WCONST

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    SECOND_RUN,     2
        .equ    RESET_SIGNAL,   0x55
        .equ    STATUS_CONFIG,  0x21
        .equ    TABLE_BANK4_DMA, MBP_OWNER_DMA << 16

        .text
        .globl  main
main:
        li      t0, MBP_MBX_H2C_MSG(0)
        lw      t1, 0(t0)
        li      t2, SECOND_RUN
        beq     t1, t2, second_run

# First run: a 64QAM DEMAP to the end, then a DEMAP of 2048 QPSK symbols at
# rate 1 with a CMAC queued behind it. Bank 4 stays with the DMA.
        OWN_BANKS MBP_OWN_CLAIM, 0, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 2, MBP_OWNER_DMA, MBP_OWNER_MAC
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_MAC
        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(1500, 20)
        VMCFG   CFG_DWEIGHT, 256
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 40
        li      a1, QAM64
        VMAC    MOP_DEMAP, 0
        WAIT_MAC_RETIRED 1

        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(2000, 16)
        VMCFG   CFG_A0, DESC0(1, 0, LINEAR, 4)
        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 2048
        li      a1, QPSK | WCONST
        VMAC    MOP_DEMAP, 0
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, 4
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR

# The host resets the core once it sees the signal
        li      t0, MBP_MBX_C2H_MSG(2)
        li      t1, RESET_SIGNAL
        sw      t1, 0(t0)
1:      j       1b

# Second run: nothing retired or queued, the MAC banks free and bank 4 kept
second_run:
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 3
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 4
        li      t0, MBP_XBAR_OWN_TABLE
        lw      t1, 0(t0)
        EXPECT  t1, TABLE_BANK4_DMA, 5

# DEMAP_SCALE is 0 after the core reset, so a DEMAP is a configuration error
        OWN_BANKS MBP_OWN_CLAIM, 0, 2, 0, MBP_OWNER_MAC
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(128, 2, LINEAR, 1)
        li      a0, 8
        li      a1, QPSK | WCONST
scale_op:
        VMAC    MOP_DEMAP, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
1:      lw      t1, 0(t0)
        andi    t2, t1, 1
        beqz    t2, 1b
        EXPECT  t1, STATUS_CONFIG, 6
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        la      t2, scale_op
        EXPECT_REG t1, t2, 7
        li      t0, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)

# An odd BPSK count starts from an empty word, and DEMAP_WEIGHT is 0 after
# the reset, so a constant weight gives zero LLRs
        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(2000, 20)
        VMCFG   CFG_S0, DESC0(192, 2, LINEAR, 1)
        li      a0, 13
        li      a1, BPSK
        VMAC    MOP_DEMAP, 0
        VMCFG   CFG_S0, DESC0(256, 2, LINEAR, 1)
        li      a0, 24
        li      a1, QAM16 | WCONST
        VMAC    MOP_DEMAP, 0
        WAIT_MAC_RETIRED 2

# Bank 2 out: the first run's words and the second run's
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 8
        li      a0, 1
        j       mbp_exit
