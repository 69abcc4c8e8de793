# ============================================================================
# top_uc3_search.S  Matched filter and peak search, made by gen_top_uc3.py
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100

        .text
        .globl  main
main:
        mv      s0, ra

# Two received signals in banks 0 and 3, zeros in the result banks 1 and 2
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU

# Every context runs the same code, Fibonacci forms, no OVSF
        CONTEXT 0, 0x20040, 0x20250, 0, 0, 1, 1, 0x8050, 0xff60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 1, 0x20040, 0x20250, 0, 0, 1, 1, 0x8050, 0xff60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 2, 0x20040, 0x20250, 0, 0, 1, 1, 0x8050, 0xff60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 3, 0x20040, 0x20250, 0, 0, 1, 1, 0x8050, 0xff60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 4, 0x20040, 0x20250, 0, 0, 1, 1, 0x8050, 0xff60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 5, 0x20040, 0x20250, 0, 0, 1, 1, 0x8050, 0xff60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 6, 0x20040, 0x20250, 0, 0, 1, 1, 0x8050, 0xff60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 7, 0x20040, 0x20250, 0, 0, 1, 1, 0x8050, 0xff60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        VCFG    CFG_CODE, 0
        VCFG    CFG_CTXBASE, 0
        li      a1, CONJ_CODES

# Broadcast matched filter of signal 0, 64 lags an operation
        li      t0, MBP_XBAR_RD_COUNT(0)
        sw      zero, 0(t0)
        VCFG    CFG_POST, POST(256, 4)
        li      a0, 319
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 1
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(64, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(64, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 2
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(128, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(128, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 3
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(192, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(192, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 4
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(256, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(256, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 5
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(320, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(320, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 6
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(384, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(384, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 7
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(448, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(448, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 8
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(512, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(512, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 9
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(576, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(576, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 10
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(640, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(640, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 11
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(704, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(704, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 12
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(768, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(768, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 13
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(832, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(832, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 14
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(896, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(896, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 15
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(960, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(960, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 16
        li      t0, MBP_XBAR_RD_COUNT(0)
        lw      s2, 0(t0)

# Broadcast matched filter of signal 1, 64 lags an operation
        li      t0, MBP_XBAR_RD_COUNT(3)
        sw      zero, 0(t0)
        VCFG    CFG_POST, POST(256, 4)
        li      a0, 319
        WAIT_RETIRED 16
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(0, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1024, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 17
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(64, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1088, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 18
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(128, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1152, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 19
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(192, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1216, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 20
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(256, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1280, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 21
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(320, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1344, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 22
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(384, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1408, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 23
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(448, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1472, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 24
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(512, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1536, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 25
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(576, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1600, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 26
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(640, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1664, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 27
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(704, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1728, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 28
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(768, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1792, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 29
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(832, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1856, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 30
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(896, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1920, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 31
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xdb8b
        sw      t1, 0x08(t0)
        li      t1, 0x38301
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x38b20
        sw      t1, 0x08(t0)
        li      t1, 0x3012b
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x320a3
        sw      t1, 0x08(t0)
        li      t1, 0x12b81
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa38f
        sw      t1, 0x08(t0)
        li      t1, 0x381a4
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x38f36
        sw      t1, 0x08(t0)
        li      t1, 0x1a4e7
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3368e
        sw      t1, 0x08(t0)
        li      t1, 0xe7a2
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x28ed0
        sw      t1, 0x08(t0)
        li      t1, 0x3a280
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(960, 3, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1984, 1, LINEAR, 1)
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        WAIT_RETIRED 32
        li      t0, MBP_XBAR_RD_COUNT(3)
        lw      s5, 0(t0)

# Plain bank-parallel correlation of the first 64 lags of signal 0
        li      t0, MBP_XBAR_RD_COUNT(0)
        sw      zero, 0(t0)
        li      a0, 256
        WAIT_RETIRED 32
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 33
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(1, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(8, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 34
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(2, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(16, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 35
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(3, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(24, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 36
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(4, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(32, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 37
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(5, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(40, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 38
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(6, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(48, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 39
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(7, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(56, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 40
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(8, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(64, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 41
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(9, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(72, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 42
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(10, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(80, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 43
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(11, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(88, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 44
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(12, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(96, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 45
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(13, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(104, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 46
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(14, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(112, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 47
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(15, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(120, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 48
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(16, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(128, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 49
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(17, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(136, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 50
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(18, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(144, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 51
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(19, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(152, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 52
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(20, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(160, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 53
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(21, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(168, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 54
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(22, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(176, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 55
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(23, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(184, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 56
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(24, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(192, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 57
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(25, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(200, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 58
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(26, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(208, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 59
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(27, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(216, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 60
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(28, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(224, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 61
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(29, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(232, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 62
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(30, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(240, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 63
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(31, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(248, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 64
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(32, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(256, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 65
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(33, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(264, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 66
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(34, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(272, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 67
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(35, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(280, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 68
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(36, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(288, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 69
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(37, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(296, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 70
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(38, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(304, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 71
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(39, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(312, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 72
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(40, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(320, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 73
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(41, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(328, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 74
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(42, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(336, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 75
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(43, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(344, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 76
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(44, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(352, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 77
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(45, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(360, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 78
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(46, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(368, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 79
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(47, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(376, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 80
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(48, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(384, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 81
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(49, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(392, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 82
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(50, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(400, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 83
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(51, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(408, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 84
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(52, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(416, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 85
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(53, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(424, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 86
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(54, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(432, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 87
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(55, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(440, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 88
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(56, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(448, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 89
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(57, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(456, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 90
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(58, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(464, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 91
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(59, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(472, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 92
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(60, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(480, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 93
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(61, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(488, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 94
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(62, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(496, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 95
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(63, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(504, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 96
        li      t0, MBP_XBAR_RD_COUNT(0)
        lw      s3, 0(t0)

# Bank-parallel correlation with staggered contexts, eight lags an operation
        li      t0, MBP_XBAR_RD_COUNT(0)
        sw      zero, 0(t0)
        VCFG    CFG_POST, POST(263, 4)
        li      a0, 263
        WAIT_RETIRED 96
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a3c3
        sw      t1, 0x08(t0)
        li      t1, 0x3fffe
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x34786
        sw      t1, 0x08(t0)
        li      t1, 0x3fffc
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x28f0d
        sw      t1, 0x08(t0)
        li      t1, 0x3fff8
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11e1b
        sw      t1, 0x08(t0)
        li      t1, 0x3fff0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23c36
        sw      t1, 0x08(t0)
        li      t1, 0x3ffe0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x786d
        sw      t1, 0x08(t0)
        li      t1, 0x3ffc1
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(512, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 97
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a3c3
        sw      t1, 0x08(t0)
        li      t1, 0x3fffe
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x34786
        sw      t1, 0x08(t0)
        li      t1, 0x3fffc
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x28f0d
        sw      t1, 0x08(t0)
        li      t1, 0x3fff8
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11e1b
        sw      t1, 0x08(t0)
        li      t1, 0x3fff0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23c36
        sw      t1, 0x08(t0)
        li      t1, 0x3ffe0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x786d
        sw      t1, 0x08(t0)
        li      t1, 0x3ffc1
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(8, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(520, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 98
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a3c3
        sw      t1, 0x08(t0)
        li      t1, 0x3fffe
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x34786
        sw      t1, 0x08(t0)
        li      t1, 0x3fffc
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x28f0d
        sw      t1, 0x08(t0)
        li      t1, 0x3fff8
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11e1b
        sw      t1, 0x08(t0)
        li      t1, 0x3fff0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23c36
        sw      t1, 0x08(t0)
        li      t1, 0x3ffe0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x786d
        sw      t1, 0x08(t0)
        li      t1, 0x3ffc1
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(16, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(528, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 99
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a3c3
        sw      t1, 0x08(t0)
        li      t1, 0x3fffe
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x34786
        sw      t1, 0x08(t0)
        li      t1, 0x3fffc
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x28f0d
        sw      t1, 0x08(t0)
        li      t1, 0x3fff8
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11e1b
        sw      t1, 0x08(t0)
        li      t1, 0x3fff0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23c36
        sw      t1, 0x08(t0)
        li      t1, 0x3ffe0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x786d
        sw      t1, 0x08(t0)
        li      t1, 0x3ffc1
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(24, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(536, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 100
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a3c3
        sw      t1, 0x08(t0)
        li      t1, 0x3fffe
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x34786
        sw      t1, 0x08(t0)
        li      t1, 0x3fffc
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x28f0d
        sw      t1, 0x08(t0)
        li      t1, 0x3fff8
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11e1b
        sw      t1, 0x08(t0)
        li      t1, 0x3fff0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23c36
        sw      t1, 0x08(t0)
        li      t1, 0x3ffe0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x786d
        sw      t1, 0x08(t0)
        li      t1, 0x3ffc1
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(32, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(544, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 101
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a3c3
        sw      t1, 0x08(t0)
        li      t1, 0x3fffe
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x34786
        sw      t1, 0x08(t0)
        li      t1, 0x3fffc
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x28f0d
        sw      t1, 0x08(t0)
        li      t1, 0x3fff8
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11e1b
        sw      t1, 0x08(t0)
        li      t1, 0x3fff0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23c36
        sw      t1, 0x08(t0)
        li      t1, 0x3ffe0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x786d
        sw      t1, 0x08(t0)
        li      t1, 0x3ffc1
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(40, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(552, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 102
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a3c3
        sw      t1, 0x08(t0)
        li      t1, 0x3fffe
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x34786
        sw      t1, 0x08(t0)
        li      t1, 0x3fffc
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x28f0d
        sw      t1, 0x08(t0)
        li      t1, 0x3fff8
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11e1b
        sw      t1, 0x08(t0)
        li      t1, 0x3fff0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23c36
        sw      t1, 0x08(t0)
        li      t1, 0x3ffe0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x786d
        sw      t1, 0x08(t0)
        li      t1, 0x3ffc1
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(48, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(560, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 103
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d1e1
        sw      t1, 0x08(t0)
        li      t1, 0x3ffff
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a3c3
        sw      t1, 0x08(t0)
        li      t1, 0x3fffe
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x34786
        sw      t1, 0x08(t0)
        li      t1, 0x3fffc
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x28f0d
        sw      t1, 0x08(t0)
        li      t1, 0x3fff8
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11e1b
        sw      t1, 0x08(t0)
        li      t1, 0x3fff0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x23c36
        sw      t1, 0x08(t0)
        li      t1, 0x3ffe0
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x786d
        sw      t1, 0x08(t0)
        li      t1, 0x3ffc1
        sw      t1, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xf0db
        sw      t1, 0x08(t0)
        li      t1, 0x3ff83
        sw      t1, 0x0C(t0)
        VCFG    CFG_A0, DESC0(56, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(568, 2, LINEAR, 1)
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 104
        li      t0, MBP_XBAR_RD_COUNT(0)
        lw      s4, 0(t0)

# Peak search on the MAC cluster
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_MAC
        li      a1, 0
        li      a0, 128
        VMCFG   CFG_A0, DESC0(0, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(128, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(256, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(384, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(512, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(640, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(768, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(896, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        WAIT_MAC_RETIRED 8
peak_loads_0:
        li      t0, MBP_VMAC_RES_MAX
        li      t2, MBP_VMAC_RES_INDEX
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        VMCFG   CFG_A0, DESC0(1024, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(1152, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(1280, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(1408, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(1536, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(1664, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(1792, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(1920, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        WAIT_MAC_RETIRED 16
peak_loads_1:
        li      t0, MBP_VMAC_RES_MAX
        li      t2, MBP_VMAC_RES_INDEX
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        li      a0, 1024
        VMCFG   CFG_A0, DESC0(0, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(1024, 1, LINEAR, 1)
        VMAC    MOP_SEARCH, 0
        WAIT_MAC_RETIRED 18
peak_loads_whole:
        li      t0, MBP_VMAC_RES_MAX
        li      t2, MBP_VMAC_RES_INDEX
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        lw      t1, 0(t0)
        lw      t3, 0(t2)
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)
        EXPECT  t1, 0, 4

        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
