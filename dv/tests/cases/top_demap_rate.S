# ============================================================================
# top_demap_rate.S  Demapper element rates and pipeline fill
# ============================================================================
# Written by gen_top_demap.py, do not edit

#include "top_demap_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            15

        .text
        .globl  main
main:
        mv      s0, ra

# Inputs and fill pattern in
        OWN_BANKS MBP_OWN_CLAIM, 0, 6, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

        MAC_SETTLE 0, 10

# 16QAM, 1200 symbols at rate 4
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        DEMAP_SCALE 3000, 17
        DEMAP   1200, QAM16

        MAC_SETTLE 1, 11

# BPSK at rate 4
        VMCFG   CFG_A0, DESC0(7, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(3, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        DEMAP_SCALE 6000, 17
        DEMAP   1001, BPSK

        MAC_SETTLE 2, 12

# QPSK at rate 4, constant weight past a B of stride 4
        VMCFG   CFG_A0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 3, LINEAR, 4)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        DEMAP_SCALE 6000, 10
        DEMAP_WEIGHT 1234
        DEMAP   998, QPSK | WCONST

        MAC_SETTLE 3, 13

# 64QAM at rate 2
        VMCFG   CFG_A0, DESC0(100, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1201, 4, LINEAR, 1)
        DEMAP_SCALE 1500, 17
        DEMAP   601, QAM64

        MAC_SETTLE 4, 14

# 16QAM, A stride 2
        VMCFG   CFG_A0, DESC0(4000, 0, LINEAR, 2)
        VMCFG   CFG_B0, DESC0(9, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(252, 5, LINEAR, 1)
        DEMAP_SCALE 3000, 17
        DEMAP   500, QAM16

        MAC_SETTLE 5, 15

# BPSK, B stride -2
        VMCFG   CFG_A0, DESC0(5, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(3000, 1, LINEAR, -2)
        VMCFG   CFG_S0, DESC0(500, 6, LINEAR, 1)
        DEMAP_SCALE 6000, 17
        DEMAP   333, BPSK

        MAC_SETTLE 6, 16

# QPSK, A stride 4
        VMCFG   CFG_A0, DESC0(1, 0, LINEAR, 4)
        VMCFG   CFG_B0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2104, 4, LINEAR, 1)
        DEMAP_SCALE 6000, 16
        DEMAP   257, QPSK

        MAC_SETTLE 7, 17

# 16QAM, B stride 0
        VMCFG   CFG_A0, DESC0(17, 2, LINEAR, 3)
        VMCFG   CFG_B0, DESC0(2000, 1, LINEAR, 0)
        VMCFG   CFG_S0, DESC0(753, 5, LINEAR, 1)
        DEMAP_SCALE 3000, 17
        DEMAP   130, QAM16

        MAC_SETTLE 8, 18

# 64QAM, A stride 2
        VMCFG   CFG_A0, DESC0(5, 0, LINEAR, 2)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(585, 6, LINEAR, 1)
        DEMAP_SCALE 1500, 17
        DEMAP   300, QAM64

        MAC_SETTLE 9, 19

# 64QAM, B stride 4
        VMCFG   CFG_A0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(1, 1, LINEAR, 4)
        VMCFG   CFG_S0, DESC0(2234, 4, LINEAR, 1)
        DEMAP_SCALE 1500, 17
        DEMAP   151, QAM64

        MAC_SETTLE 10, 20

# BPSK, A stride 6, B stride 3
        VMCFG   CFG_A0, DESC0(11, 0, LINEAR, 6)
        VMCFG   CFG_B0, DESC0(1, 1, LINEAR, 3)
        VMCFG   CFG_S0, DESC0(884, 5, LINEAR, 1)
        DEMAP_SCALE 6000, 17
        DEMAP   402, BPSK

        MAC_SETTLE 11, 21

# QPSK, A stride 12, constant weight
        VMCFG   CFG_A0, DESC0(3, 2, LINEAR, 12)
        VMCFG   CFG_B0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1036, 6, LINEAR, 1)
        DEMAP_SCALE 6000, 10
        DEMAP_WEIGHT 77
        DEMAP   203, QPSK | WCONST

        MAC_SETTLE 12, 22

# 64QAM, A stride -3 at rate 2
        VMCFG   CFG_A0, DESC0(4000, 0, LINEAR, -3)
        VMCFG   CFG_B0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2462, 4, LINEAR, 1)
        DEMAP_SCALE 1500, 17
        DEMAP   88, QAM64

        MAC_SETTLE 13, 23

# 16QAM, 400 symbols, then
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(986, 5, LINEAR, 1)
        DEMAP_SCALE 3000, 17
        DEMAP   400, QAM16

# QPSK, 203 symbols right behind it
        VMCFG   CFG_A0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1139, 6, LINEAR, 1)
        DEMAP_SCALE 6000, 16
        DEMAP   203, QPSK

# Results out
        MAC_SETTLE OPS, 3
        OWN_BANKS MBP_OWN_TRANSFER, 4, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 4
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS, 5
        li      a0, 1
        mv      ra, s0
        ret
