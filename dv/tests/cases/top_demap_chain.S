# ============================================================================
# top_demap_chain.S  Equalizer, weights and DEMAP of a receive chain
# ============================================================================

#include "top_macros.inc"

        .equ    MOP_DEMAP,      MBP_MAC_DEMAP
        .equ    CFG_DSCALE,     MBP_VCFG_DEMAP_SCALE
        .equ    QAM16,          MBP_DEMAP_QAM16
        .equ    QAM64,          MBP_DEMAP_QAM64

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    SYMBOLS,        256
        .equ    SECOND,         512

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 4, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 4, MBP_OWNER_DMA, MBP_OWNER_MAC
        OWN     MBP_OWN_CLAIM, 5, 0, MBP_OWNER_MAC
        li      a0, SYMBOLS

# 64QAM block: x = y conj(h) into bank 2, and one weight per symbol from a
# MAG2 with a dump after every symbol, I = sat16(rnd(|h|^2 / 2^15)) and
# Q = 0, into bank 3
        VMCFG   CFG_A0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a1, 0
        VMAC    MOP_CMUL, MAC_CONJ
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_POST, POST(1, 15)
        VMAC    MOP_MAG2, MAC_CLR
        VMCFG   CFG_POST, POST(0, 0)

# LLRs into bank 4 with the weights from B
        VMCFG   CFG_A0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(1500, 22)
        li      a1, QAM64
        VMAC    MOP_DEMAP, 0

# 16QAM block: the weight is the I part of a CMUL of h by conj(h), with h
# copied to bank 5 first because A and B may not share a bank
        VMCFG   CFG_A0, DESC0(SECOND, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        li      a1, 0
        VMAC    MOP_COPY, 0
        VMCFG   CFG_A0, DESC0(SECOND, 1, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(SECOND, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(SECOND, 2, LINEAR, 1)
        VMAC    MOP_CMUL, MAC_CONJ
        VMCFG   CFG_A0, DESC0(SECOND, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(SECOND, 3, LINEAR, 1)
        VMAC    MOP_CMUL, MAC_CONJ
        VMCFG   CFG_A0, DESC0(SECOND, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(SECOND, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(SECOND, 4, LINEAR, 1)
        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(3000, 21)
        li      a1, QAM16
        VMAC    MOP_DEMAP, 0

# Symbols, weights and LLRs out once the last DEMAP has retired
        WAIT_MAC_RETIRED 7
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 3
        OWN_BANKS MBP_OWN_TRANSFER, 2, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 4
        li      a0, 1
        mv      ra, s0
        ret
