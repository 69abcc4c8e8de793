# ============================================================================
# top_demap_arith.S  Demapper arithmetic, weights, scales and streams
# ============================================================================
# Written by gen_top_demap.py, do not edit

#include "top_demap_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            106

        .text
        .globl  main
main:
        mv      s0, ra

# Inputs and fill pattern in
        OWN_BANKS MBP_OWN_CLAIM, 0, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# BPSK, L = 2
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 18
        DEMAP   2, BPSK

# BPSK, odd L = 7
        VMCFG   CFG_A0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        DEMAP_SCALE 4000, 23
        DEMAP   7, BPSK

# BPSK, odd L = 13
        VMCFG   CFG_A0, DESC0(8, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(8, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 22
        DEMAP   13, BPSK

# BPSK, breakpoints of a = 8, shift 1
        VMCFG   CFG_A0, DESC0(4, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(3, 5, LINEAR, 1)
        DEMAP_SCALE 8, 1
        DEMAP_WEIGHT 1
        DEMAP   102, BPSK | WCONST

# BPSK, breakpoints of a = 8, shift 0
        VMCFG   CFG_A0, DESC0(108, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(7, 4, LINEAR, 1)
        DEMAP_SCALE 8, 0
        DEMAP_WEIGHT 1
        DEMAP   102, BPSK | WCONST

# BPSK, breakpoints of a = 1000, shift 7
        VMCFG   CFG_A0, DESC0(212, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(30, 5, LINEAR, 1)
        DEMAP_SCALE 1000, 7
        DEMAP_WEIGHT 1
        DEMAP   102, BPSK | WCONST

# BPSK, breakpoints of a = 4095, shift 10
        VMCFG   CFG_A0, DESC0(316, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(34, 4, LINEAR, 1)
        DEMAP_SCALE 4095, 10
        DEMAP_WEIGHT 1
        DEMAP   102, BPSK | WCONST

# BPSK, weights of every sign
        VMCFG   CFG_A0, DESC0(420, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(4, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(57, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 12
        DEMAP   64, BPSK

# BPSK, constant weight 0, shift 0
        VMCFG   CFG_A0, DESC0(24, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(61, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT 0
        DEMAP   21, BPSK | WCONST

# BPSK, constant weight -7, shift 0
        VMCFG   CFG_A0, DESC0(24, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(74, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT -7
        DEMAP   21, BPSK | WCONST

# BPSK, constant weight -32768, shift 3
        VMCFG   CFG_A0, DESC0(24, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(68, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 3
        DEMAP_WEIGHT -32768
        DEMAP   21, BPSK | WCONST

# BPSK, constant weight 32767, shift 14
        VMCFG   CFG_A0, DESC0(24, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(81, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 14
        DEMAP_WEIGHT 32767
        DEMAP   21, BPSK | WCONST

# BPSK, constant weight 3, shift 0
        VMCFG   CFG_A0, DESC0(24, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(75, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT 3
        DEMAP   21, BPSK | WCONST

# BPSK, full scale, a = 1, shift 0
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(88, 5, LINEAR, 1)
        DEMAP_SCALE 1, 0
        DEMAP_WEIGHT 32767
        DEMAP   49, BPSK | WCONST

# BPSK, full scale, a = 1, shift 16
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(82, 4, LINEAR, 1)
        DEMAP_SCALE 1, 16
        DEMAP_WEIGHT 32767
        DEMAP   49, BPSK | WCONST

# BPSK, full scale, a = 1, shift 31
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(102, 5, LINEAR, 1)
        DEMAP_SCALE 1, 31
        DEMAP_WEIGHT 32767
        DEMAP   49, BPSK | WCONST

# BPSK, full scale, a = 1, weights from B
        VMCFG   CFG_A0, DESC0(48, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(24, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(96, 4, LINEAR, 1)
        DEMAP_SCALE 1, 24
        DEMAP   49, BPSK

# BPSK, full scale, a = 32767, shift 0
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(116, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 0
        DEMAP_WEIGHT 32767
        DEMAP   49, BPSK | WCONST

# BPSK, full scale, a = 32767, shift 16
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(110, 4, LINEAR, 1)
        DEMAP_SCALE 32767, 16
        DEMAP_WEIGHT 32767
        DEMAP   49, BPSK | WCONST

# BPSK, full scale, a = 32767, shift 31
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(130, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 31
        DEMAP_WEIGHT 32767
        DEMAP   49, BPSK | WCONST

# BPSK, full scale, a = 32767, weights from B
        VMCFG   CFG_A0, DESC0(48, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(76, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(124, 4, LINEAR, 1)
        DEMAP_SCALE 32767, 24
        DEMAP   49, BPSK

# BPSK, full range, a = 1, shift 31
        VMCFG   CFG_A0, DESC0(536, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(68, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(144, 5, LINEAR, 1)
        DEMAP_SCALE 1, 31
        DEMAP   27, BPSK

# BPSK, full range, a = 5461, shift 31
        VMCFG   CFG_A0, DESC0(564, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(96, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(138, 4, LINEAR, 1)
        DEMAP_SCALE 5461, 31
        DEMAP   54, BPSK

# QPSK, L = 2
        VMCFG   CFG_A0, DESC0(620, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(152, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(152, 5, LINEAR, 1)
        DEMAP_SCALE 300, 16
        DEMAP   2, QPSK

# QPSK, odd L = 5
        VMCFG   CFG_A0, DESC0(100, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(128, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(153, 4, LINEAR, 1)
        DEMAP_SCALE 300, 18
        DEMAP   5, QPSK

# QPSK, odd L = 3
        VMCFG   CFG_A0, DESC0(108, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(136, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(154, 5, LINEAR, 1)
        DEMAP_SCALE 300, 16
        DEMAP   3, QPSK

# QPSK, breakpoints of a = 8, shift 1
        VMCFG   CFG_A0, DESC0(624, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(157, 4, LINEAR, 1)
        DEMAP_SCALE 8, 1
        DEMAP_WEIGHT 1
        DEMAP   102, QPSK | WCONST

# QPSK, breakpoints of a = 8, shift 0
        VMCFG   CFG_A0, DESC0(728, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(157, 5, LINEAR, 1)
        DEMAP_SCALE 8, 0
        DEMAP_WEIGHT 1
        DEMAP   102, QPSK | WCONST

# QPSK, breakpoints of a = 1000, shift 7
        VMCFG   CFG_A0, DESC0(832, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(209, 4, LINEAR, 1)
        DEMAP_SCALE 1000, 7
        DEMAP_WEIGHT 1
        DEMAP   102, QPSK | WCONST

# QPSK, breakpoints of a = 4095, shift 10
        VMCFG   CFG_A0, DESC0(936, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(209, 5, LINEAR, 1)
        DEMAP_SCALE 4095, 10
        DEMAP_WEIGHT 1
        DEMAP   102, QPSK | WCONST

# QPSK, weights of every sign
        VMCFG   CFG_A0, DESC0(1040, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(156, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(261, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 12
        DEMAP   64, QPSK

# QPSK, constant weight 0, shift 0
        VMCFG   CFG_A0, DESC0(112, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(261, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT 0
        DEMAP   21, QPSK | WCONST

# QPSK, constant weight -7, shift 0
        VMCFG   CFG_A0, DESC0(112, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(294, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT -7
        DEMAP   21, QPSK | WCONST

# QPSK, constant weight -32768, shift 3
        VMCFG   CFG_A0, DESC0(112, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(273, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 3
        DEMAP_WEIGHT -32768
        DEMAP   21, QPSK | WCONST

# QPSK, constant weight 32767, shift 14
        VMCFG   CFG_A0, DESC0(112, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(306, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 14
        DEMAP_WEIGHT 32767
        DEMAP   21, QPSK | WCONST

# QPSK, constant weight 3, shift 0
        VMCFG   CFG_A0, DESC0(112, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(285, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT 3
        DEMAP   21, QPSK | WCONST

# QPSK, full scale, a = 1, shift 0
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(318, 4, LINEAR, 1)
        DEMAP_SCALE 1, 0
        DEMAP_WEIGHT 32767
        DEMAP   49, QPSK | WCONST

# QPSK, full scale, a = 1, shift 16
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(297, 5, LINEAR, 1)
        DEMAP_SCALE 1, 16
        DEMAP_WEIGHT 32767
        DEMAP   49, QPSK | WCONST

# QPSK, full scale, a = 1, shift 31
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(344, 4, LINEAR, 1)
        DEMAP_SCALE 1, 31
        DEMAP_WEIGHT 32767
        DEMAP   49, QPSK | WCONST

# QPSK, full scale, a = 1, weights from B
        VMCFG   CFG_A0, DESC0(48, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(140, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(323, 5, LINEAR, 1)
        DEMAP_SCALE 1, 24
        DEMAP   49, QPSK

# QPSK, full scale, a = 32767, shift 0
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(370, 4, LINEAR, 1)
        DEMAP_SCALE 32767, 0
        DEMAP_WEIGHT 32767
        DEMAP   49, QPSK | WCONST

# QPSK, full scale, a = 32767, shift 16
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(349, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 16
        DEMAP_WEIGHT 32767
        DEMAP   49, QPSK | WCONST

# QPSK, full scale, a = 32767, shift 31
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(396, 4, LINEAR, 1)
        DEMAP_SCALE 32767, 31
        DEMAP_WEIGHT 32767
        DEMAP   49, QPSK | WCONST

# QPSK, full scale, a = 32767, weights from B
        VMCFG   CFG_A0, DESC0(48, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(192, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(375, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 24
        DEMAP   49, QPSK

# QPSK, full range, a = 2, shift 0
        VMCFG   CFG_A0, DESC0(1104, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(220, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(422, 4, LINEAR, 1)
        DEMAP_SCALE 2, 0
        DEMAP   39, QPSK

# QPSK, full range, a = 12000, shift 0
        VMCFG   CFG_A0, DESC0(1144, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(260, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(401, 5, LINEAR, 1)
        DEMAP_SCALE 12000, 0
        DEMAP   60, QPSK

# 16QAM, L = 2
        VMCFG   CFG_A0, DESC0(1204, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(320, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(443, 4, LINEAR, 1)
        DEMAP_SCALE 300, 19
        DEMAP   2, QAM16

# 16QAM, odd L = 9
        VMCFG   CFG_A0, DESC0(136, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(244, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(432, 5, LINEAR, 1)
        DEMAP_SCALE 300, 18
        DEMAP   9, QAM16

# 16QAM, odd L = 3
        VMCFG   CFG_A0, DESC0(148, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(256, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(446, 4, LINEAR, 1)
        DEMAP_SCALE 300, 17
        DEMAP   3, QAM16

# 16QAM, breakpoints of a = 8, shift 1
        VMCFG   CFG_A0, DESC0(1208, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(442, 5, LINEAR, 1)
        DEMAP_SCALE 8, 1
        DEMAP_WEIGHT 1
        DEMAP   102, QAM16 | WCONST

# 16QAM, breakpoints of a = 8, shift 0
        VMCFG   CFG_A0, DESC0(1312, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(450, 4, LINEAR, 1)
        DEMAP_SCALE 8, 0
        DEMAP_WEIGHT 1
        DEMAP   102, QAM16 | WCONST

# 16QAM, breakpoints of a = 1000, shift 7
        VMCFG   CFG_A0, DESC0(1416, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(545, 5, LINEAR, 1)
        DEMAP_SCALE 1000, 7
        DEMAP_WEIGHT 1
        DEMAP   102, QAM16 | WCONST

# 16QAM, breakpoints of a = 4095, shift 10
        VMCFG   CFG_A0, DESC0(1520, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(553, 4, LINEAR, 1)
        DEMAP_SCALE 4095, 10
        DEMAP_WEIGHT 1
        DEMAP   102, QAM16 | WCONST

# 16QAM, weights of every sign
        VMCFG   CFG_A0, DESC0(1624, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(324, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(648, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 12
        DEMAP   64, QAM16

# 16QAM, constant weight 0, shift 0
        VMCFG   CFG_A0, DESC0(152, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(656, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT 0
        DEMAP   21, QAM16 | WCONST

# 16QAM, constant weight -7, shift 0
        VMCFG   CFG_A0, DESC0(152, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(713, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT -7
        DEMAP   21, QAM16 | WCONST

# 16QAM, constant weight -32768, shift 3
        VMCFG   CFG_A0, DESC0(152, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(678, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 3
        DEMAP_WEIGHT -32768
        DEMAP   21, QAM16 | WCONST

# 16QAM, constant weight 32767, shift 14
        VMCFG   CFG_A0, DESC0(152, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(735, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 14
        DEMAP_WEIGHT 32767
        DEMAP   21, QAM16 | WCONST

# 16QAM, constant weight 3, shift 0
        VMCFG   CFG_A0, DESC0(152, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(700, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT 3
        DEMAP   21, QAM16 | WCONST

# 16QAM, full scale, a = 1, shift 0
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(757, 5, LINEAR, 1)
        DEMAP_SCALE 1, 0
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM16 | WCONST

# 16QAM, full scale, a = 1, shift 16
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(722, 4, LINEAR, 1)
        DEMAP_SCALE 1, 16
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM16 | WCONST

# 16QAM, full scale, a = 1, shift 31
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(807, 5, LINEAR, 1)
        DEMAP_SCALE 1, 31
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM16 | WCONST

# 16QAM, full scale, a = 1, weights from B
        VMCFG   CFG_A0, DESC0(48, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(260, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(772, 4, LINEAR, 1)
        DEMAP_SCALE 1, 24
        DEMAP   49, QAM16

# 16QAM, full scale, a = 32767, shift 0
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(857, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 0
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM16 | WCONST

# 16QAM, full scale, a = 32767, shift 16
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(822, 4, LINEAR, 1)
        DEMAP_SCALE 32767, 16
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM16 | WCONST

# 16QAM, full scale, a = 32767, shift 31
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(907, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 31
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM16 | WCONST

# 16QAM, full scale, a = 32767, weights from B
        VMCFG   CFG_A0, DESC0(48, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(312, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(872, 4, LINEAR, 1)
        DEMAP_SCALE 32767, 24
        DEMAP   49, QAM16

# 16QAM, full range, a = 1023, shift 21
        VMCFG   CFG_A0, DESC0(1688, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(388, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(957, 5, LINEAR, 1)
        DEMAP_SCALE 1023, 21
        DEMAP   54, QAM16

# 16QAM, full range, a = 1023, shift 0
        VMCFG   CFG_A0, DESC0(1744, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(444, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(922, 4, LINEAR, 1)
        DEMAP_SCALE 1023, 0
        DEMAP   57, QAM16

# 64QAM, L = 2
        VMCFG   CFG_A0, DESC0(1804, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(504, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1012, 5, LINEAR, 1)
        DEMAP_SCALE 1000, 21
        DEMAP   2, QAM64

# 64QAM, odd L = 11
        VMCFG   CFG_A0, DESC0(176, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(364, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(980, 4, LINEAR, 1)
        DEMAP_SCALE 1000, 21
        DEMAP   11, QAM64

# 64QAM, odd L = 3
        VMCFG   CFG_A0, DESC0(188, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(376, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1016, 5, LINEAR, 1)
        DEMAP_SCALE 1000, 21
        DEMAP   3, QAM64

# 64QAM, breakpoints of a = 8, shift 1
        VMCFG   CFG_A0, DESC0(1808, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(998, 4, LINEAR, 1)
        DEMAP_SCALE 8, 1
        DEMAP_WEIGHT 1
        DEMAP   102, QAM64 | WCONST

# 64QAM, breakpoints of a = 8, shift 0
        VMCFG   CFG_A0, DESC0(1912, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1022, 5, LINEAR, 1)
        DEMAP_SCALE 8, 0
        DEMAP_WEIGHT 1
        DEMAP   102, QAM64 | WCONST

# 64QAM, breakpoints of a = 1000, shift 7
        VMCFG   CFG_A0, DESC0(2016, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1152, 4, LINEAR, 1)
        DEMAP_SCALE 1000, 7
        DEMAP_WEIGHT 1
        DEMAP   102, QAM64 | WCONST

# 64QAM, breakpoints of a = 4095, shift 10
        VMCFG   CFG_A0, DESC0(2120, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1176, 5, LINEAR, 1)
        DEMAP_SCALE 4095, 10
        DEMAP_WEIGHT 1
        DEMAP   102, QAM64 | WCONST

# 64QAM, weights of every sign
        VMCFG   CFG_A0, DESC0(2224, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(508, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1306, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 12
        DEMAP   64, QAM64

# 64QAM, constant weight 0, shift 0
        VMCFG   CFG_A0, DESC0(192, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1330, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT 0
        DEMAP   21, QAM64 | WCONST

# 64QAM, constant weight -7, shift 0
        VMCFG   CFG_A0, DESC0(192, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1403, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT -7
        DEMAP   21, QAM64 | WCONST

# 64QAM, constant weight -32768, shift 3
        VMCFG   CFG_A0, DESC0(192, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1363, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 3
        DEMAP_WEIGHT -32768
        DEMAP   21, QAM64 | WCONST

# 64QAM, constant weight 32767, shift 14
        VMCFG   CFG_A0, DESC0(192, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1436, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 14
        DEMAP_WEIGHT 32767
        DEMAP   21, QAM64 | WCONST

# 64QAM, constant weight 3, shift 0
        VMCFG   CFG_A0, DESC0(192, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1396, 5, LINEAR, 1)
        DEMAP_SCALE 2000, 0
        DEMAP_WEIGHT 3
        DEMAP   21, QAM64 | WCONST

# 64QAM, full scale, a = 1, shift 0
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1469, 4, LINEAR, 1)
        DEMAP_SCALE 1, 0
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM64 | WCONST

# 64QAM, full scale, a = 1, shift 16
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1429, 5, LINEAR, 1)
        DEMAP_SCALE 1, 16
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM64 | WCONST

# 64QAM, full scale, a = 1, shift 31
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1544, 4, LINEAR, 1)
        DEMAP_SCALE 1, 31
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM64 | WCONST

# 64QAM, full scale, a = 1, weights from B
        VMCFG   CFG_A0, DESC0(48, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(380, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1504, 5, LINEAR, 1)
        DEMAP_SCALE 1, 24
        DEMAP   49, QAM64

# 64QAM, full scale, a = 32767, shift 0
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1619, 4, LINEAR, 1)
        DEMAP_SCALE 32767, 0
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM64 | WCONST

# 64QAM, full scale, a = 32767, shift 16
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1579, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 16
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM64 | WCONST

# 64QAM, full scale, a = 32767, shift 31
        VMCFG   CFG_A0, DESC0(484, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1694, 4, LINEAR, 1)
        DEMAP_SCALE 32767, 31
        DEMAP_WEIGHT 32767
        DEMAP   49, QAM64 | WCONST

# 64QAM, full scale, a = 32767, weights from B
        VMCFG   CFG_A0, DESC0(48, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(432, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1654, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 24
        DEMAP   49, QAM64

# 64QAM, full range, a = 12000, shift 31
        VMCFG   CFG_A0, DESC0(2288, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(572, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1769, 4, LINEAR, 1)
        DEMAP_SCALE 12000, 31
        DEMAP   60, QAM64

# 64QAM, full range, a = 32767, shift 0
        VMCFG   CFG_A0, DESC0(2348, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(632, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1729, 5, LINEAR, 1)
        DEMAP_SCALE 32767, 0
        DEMAP   40, QAM64

# BPSK, A stride 3, B stride -1
        VMCFG   CFG_A0, DESC0(2388, 0, LINEAR, 3)
        VMCFG   CFG_B0, DESC0(712, 1, LINEAR, -1)
        VMCFG   CFG_S0, DESC0(1860, 4, LINEAR, 1)
        DEMAP_SCALE 1500, 10
        DEMAP   40, BPSK

# BPSK, circular A with a wrap, constant weight, B left PAIRED
        VMCFG   CFG_A0, DESC0(266, 2, CIRC, 1)
        VMCFG   CFG_A1, DESC1_CIRC(216, 64)
        VMCFG   CFG_B0, DESC0(0, 2, PAIRED, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(3)
        VMCFG   CFG_S0, DESC0(1790, 5, LINEAR, 1)
        DEMAP_SCALE 1500, 2
        DEMAP_WEIGHT 200
        DEMAP   90, BPSK | WCONST

# BPSK, circular S with a wrap
        VMCFG   CFG_A0, DESC0(2388, 0, LINEAR, -5)
        VMCFG   CFG_B0, DESC0(484, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1825, 5, CIRC, 1)
        VMCFG   CFG_S1, DESC1_CIRC(1816, 12)
        DEMAP_SCALE 1500, 9
        DEMAP   30, BPSK

# QPSK, A stride 3, B stride -1
        VMCFG   CFG_A0, DESC0(2512, 0, LINEAR, 3)
        VMCFG   CFG_B0, DESC0(756, 1, LINEAR, -1)
        VMCFG   CFG_S0, DESC0(1829, 5, LINEAR, 1)
        DEMAP_SCALE 1500, 10
        DEMAP   40, QPSK

# QPSK, circular A with a wrap, constant weight, B left PAIRED
        VMCFG   CFG_A0, DESC0(330, 2, CIRC, 1)
        VMCFG   CFG_A1, DESC1_CIRC(280, 64)
        VMCFG   CFG_B0, DESC0(0, 2, PAIRED, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(3)
        VMCFG   CFG_S0, DESC0(1871, 4, LINEAR, 1)
        DEMAP_SCALE 1500, 2
        DEMAP_WEIGHT 200
        DEMAP   90, QPSK | WCONST

# QPSK, circular S with a wrap
        VMCFG   CFG_A0, DESC0(2512, 0, LINEAR, -5)
        VMCFG   CFG_B0, DESC0(516, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1869, 5, CIRC, 1)
        VMCFG   CFG_S1, DESC1_CIRC(1852, 20)
        DEMAP_SCALE 1500, 9
        DEMAP   30, QPSK

# 16QAM, A stride 3, B stride -1
        VMCFG   CFG_A0, DESC0(2636, 0, LINEAR, 3)
        VMCFG   CFG_B0, DESC0(800, 1, LINEAR, -1)
        VMCFG   CFG_S0, DESC0(1917, 4, LINEAR, 1)
        DEMAP_SCALE 1500, 10
        DEMAP   40, QAM16

# 16QAM, circular A with a wrap, constant weight, B left PAIRED
        VMCFG   CFG_A0, DESC0(394, 2, CIRC, 1)
        VMCFG   CFG_A1, DESC1_CIRC(344, 64)
        VMCFG   CFG_B0, DESC0(0, 2, PAIRED, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(3)
        VMCFG   CFG_S0, DESC0(1873, 5, LINEAR, 1)
        DEMAP_SCALE 1500, 2
        DEMAP_WEIGHT 200
        DEMAP   90, QAM16 | WCONST

# 16QAM, circular S with a wrap
        VMCFG   CFG_A0, DESC0(2636, 0, LINEAR, -5)
        VMCFG   CFG_B0, DESC0(548, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1997, 5, CIRC, 1)
        VMCFG   CFG_S1, DESC1_CIRC(1964, 36)
        DEMAP_SCALE 1500, 9
        DEMAP   30, QAM16

# 64QAM, A stride 3, B stride -1
        VMCFG   CFG_A0, DESC0(2760, 0, LINEAR, 3)
        VMCFG   CFG_B0, DESC0(844, 1, LINEAR, -1)
        VMCFG   CFG_S0, DESC0(2001, 5, LINEAR, 1)
        DEMAP_SCALE 1500, 10
        DEMAP   40, QAM64

# 64QAM, circular A with a wrap, constant weight, B left PAIRED
        VMCFG   CFG_A0, DESC0(458, 2, CIRC, 1)
        VMCFG   CFG_A1, DESC1_CIRC(408, 64)
        VMCFG   CFG_B0, DESC0(0, 2, PAIRED, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(3)
        VMCFG   CFG_S0, DESC0(1958, 4, LINEAR, 1)
        DEMAP_SCALE 1500, 2
        DEMAP_WEIGHT 200
        DEMAP   90, QAM64 | WCONST

# 64QAM, circular S with a wrap
        VMCFG   CFG_A0, DESC0(2760, 0, LINEAR, -5)
        VMCFG   CFG_B0, DESC0(580, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2113, 5, CIRC, 1)
        VMCFG   CFG_S1, DESC1_CIRC(2064, 52)
        DEMAP_SCALE 1500, 9
        DEMAP   30, QAM64

# BPSK, negative I with a positive sum, shift 0
        VMCFG   CFG_A0, DESC0(2884, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2094, 4, LINEAR, 1)
        DEMAP_SCALE 1000, 0
        DEMAP_WEIGHT 1
        DEMAP   2, BPSK | WCONST

# BPSK, negative I with a positive sum, shift 1
        VMCFG   CFG_A0, DESC0(2884, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2117, 5, LINEAR, 1)
        DEMAP_SCALE 1000, 1
        DEMAP_WEIGHT 1
        DEMAP   2, BPSK | WCONST

# Results out
        MAC_SETTLE OPS, 3
        OWN_BANKS MBP_OWN_TRANSFER, 4, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 4
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS, 5
        li      a0, 1
        mv      ra, s0
        ret
