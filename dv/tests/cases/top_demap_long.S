# ============================================================================
# top_demap_long.S  Demapper operations of full length
# ============================================================================
# Written by gen_top_demap.py, do not edit

#include "top_demap_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            4

        .text
        .globl  main
main:
        mv      s0, ra

# Inputs and fill pattern in
        OWN_BANKS MBP_OWN_CLAIM, 0, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# BPSK, 4096 symbols
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        DEMAP_SCALE 5000, 19
        DEMAP   4096, BPSK

# QPSK, 4096 symbols, constant weight
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)
        DEMAP_SCALE 9000, 16
        DEMAP_WEIGHT 300
        DEMAP   4096, QPSK | WCONST

# 16QAM, 4096 symbols
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        DEMAP_SCALE 6000, 18
        DEMAP   4096, QAM16

# 64QAM, 2730 symbols
        VMCFG   CFG_A0, DESC0(1366, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(7, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        DEMAP_SCALE 3000, 19
        DEMAP   2730, QAM64

# Results out
        MAC_SETTLE OPS, 3
        OWN_BANKS MBP_OWN_TRANSFER, 2, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 4
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS, 5
        li      a0, 1
        mv      ra, s0
        ret
