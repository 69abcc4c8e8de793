# ============================================================================
# top_uc2_rake.S  Rake despreading and combining, made by gen_top_uc2.py
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100

        .text
        .globl  main
main:
        mv      s0, ra

# Samples in bank 0, zeros in the despread bank 1, (1, 0) in bank 2
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_MAC
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_MAC
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_MAC

# Both context sets on the first cell at chip 0
        CONTEXT 0, 0x20040, 0x20250, 0x1, 0x3ffff, 1, 1, 0x8050, 0xff60, OVSF_WORD(0, 5, 0), CG_GOLD + CG_OVSF + CG_FIB_A + CG_FIB_B
        CONTEXT 1, 0x20040, 0x20250, 0x1, 0x3ffff, 1, 1, 0x8050, 0xff60, OVSF_WORD(5, 5, 0), CG_GOLD + CG_OVSF + CG_FIB_A + CG_FIB_B
        CONTEXT 2, 0x20040, 0x20250, 0x1, 0x3ffff, 1, 1, 0x8050, 0xff60, OVSF_WORD(17, 5, 0), CG_GOLD + CG_OVSF + CG_FIB_A + CG_FIB_B
        CONTEXT 4, 0x20040, 0x20250, 0x1, 0x3ffff, 1, 1, 0x8050, 0xff60, OVSF_WORD(0, 5, 0), CG_GOLD + CG_OVSF + CG_FIB_A + CG_FIB_B
        CONTEXT 5, 0x20040, 0x20250, 0x1, 0x3ffff, 1, 1, 0x8050, 0xff60, OVSF_WORD(5, 5, 0), CG_GOLD + CG_OVSF + CG_FIB_A + CG_FIB_B
        CONTEXT 6, 0x20040, 0x20250, 0x1, 0x3ffff, 1, 1, 0x8050, 0xff60, OVSF_WORD(17, 5, 0), CG_GOLD + CG_OVSF + CG_FIB_A + CG_FIB_B

        VCFG    CFG_CODE, 0
        VCFG    CFG_POST, POST(32, 2)
        li      a0, 512
        li      a1, CONJ_CODES
        li      t0, MBP_MBX_C2H_MSG(1)
        li      t1, 1
        sw      t1, 0(t0)

# Finger 0: cell 0, path 0, delay 148
        VCFG    CFG_A0, DESC0(148, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 1: cell 0, path 1, delay 163
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x23dd
        sw      t1, 0x24(t0)
        li      t1, 0x106e1
        sw      t1, 0x28(t0)
        li      t1, 512
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23dd
        sw      t1, 0x24(t0)
        li      t1, 0x106e1
        sw      t1, 0x28(t0)
        li      t1, 512
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x23dd
        sw      t1, 0x24(t0)
        li      t1, 0x106e1
        sw      t1, 0x28(t0)
        li      t1, 512
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(163, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(136, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 2: cell 0, path 2, delay 215
        WAIT_RETIRED 1
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(215, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(272, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 3: cell 0, path 3, delay 223
        WAIT_RETIRED 2
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(223, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(408, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 4: cell 1, path 0, delay 13
        WAIT_RETIRED 3
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1a668
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1a668
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1a668
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(13, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(544, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 5: cell 1, path 1, delay 53
        WAIT_RETIRED 4
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1a668
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1a668
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1a668
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(53, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(680, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 6: cell 1, path 2, delay 68
        WAIT_RETIRED 5
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(68, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(816, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 7: cell 1, path 3, delay 71
        WAIT_RETIRED 6
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(71, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(952, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 8: cell 2, path 0, delay 31
        WAIT_RETIRED 7
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(31, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1088, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 9: cell 2, path 1, delay 118
        WAIT_RETIRED 8
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(118, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1224, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 10: cell 2, path 2, delay 191
        WAIT_RETIRED 9
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(191, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1360, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 11: cell 2, path 3, delay 195
        WAIT_RETIRED 10
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(195, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1496, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 12: cell 3, path 0, delay 66
        WAIT_RETIRED 11
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x3d178
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3d178
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x3d178
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(66, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1632, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 13: cell 3, path 1, delay 71
        WAIT_RETIRED 12
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x3d178
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x3d178
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3d178
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(71, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1768, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 14: cell 3, path 2, delay 81
        WAIT_RETIRED 13
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(81, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1904, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 15: cell 3, path 3, delay 172
        WAIT_RETIRED 14
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(172, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2040, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 16: cell 4, path 0, delay 113
        WAIT_RETIRED 15
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x3c0e1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3c0e1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x3c0e1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(113, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2176, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 17: cell 4, path 1, delay 120
        WAIT_RETIRED 16
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x3c0e1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x3c0e1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3c0e1
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(120, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2312, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 18: cell 4, path 2, delay 132
        WAIT_RETIRED 17
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(132, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2448, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 19: cell 4, path 3, delay 139
        WAIT_RETIRED 18
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(139, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2584, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 20: cell 5, path 0, delay 81
        WAIT_RETIRED 19
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1aa67
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1aa67
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1aa67
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(81, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2720, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 21: cell 5, path 1, delay 148
        WAIT_RETIRED 20
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1aa67
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1aa67
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1aa67
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(148, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2856, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 22: cell 5, path 2, delay 166
        WAIT_RETIRED 21
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(166, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2992, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Finger 23: cell 5, path 3, delay 187
        WAIT_RETIRED 22
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1d0d0
        sw      t1, 0x24(t0)
        li      t1, 0x1062e
        sw      t1, 0x28(t0)
        li      t1, 1024
        sw      t1, 0x2C(t0)
        VCFG    CFG_A0, DESC0(187, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(3128, 1, LINEAR, 1)
        VCFG    CFG_CTXBASE, 4
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

        WAIT_RETIRED 24
        li      t0, MBP_MBX_C2H_MSG(1)
        li      t1, 2
        sw      t1, 0(t0)

# Channel estimates: the pilot mean of each finger, 17 elements with the zero gap
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_MAC
        VMCFG   CFG_A0, DESC0(0, 1, LINEAR, 8)
        VMCFG   CFG_B0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_POST, POST(17, 4)
        li      a0, 408
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR

# Maximal ratio combining of both data codes, finger by finger in each symbol
        VMCFG   CFG_A1, DESC1_CIRC(0, 3256)
        VMCFG   CFG_B0, DESC0(0, 3, CIRC, 1)
        VMCFG   CFG_B1, DESC1_CIRC(0, 24)
        VMCFG   CFG_POST, POST(24, 6)
        li      a0, 384
        li      a1, 4
        VMCFG   CFG_A0, DESC0(1, 1, CIRC, 136)
        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        VMAC    MOP_CMAC, MAC_CONJ + MAC_CLR
        VMCFG   CFG_A0, DESC0(2, 1, CIRC, 136)
        VMCFG   CFG_S0, DESC0(16, 4, LINEAR, 1)
        VMAC    MOP_CMAC, MAC_CONJ + MAC_CLR
        WAIT_MAC_RETIRED 3

        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
