# ============================================================================
# top_cgen_codes.S  Context code sources in every load mode
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            15

        .text
        .globl  main
main:
        mv      s0, ra

# Samples into banks 0 and 1, filler in the result banks 2 and 3
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU

# Contexts: Galois and Fibonacci Gold codes, OVSF, zero and constant chips
        CONTEXT 0, 0x1000004, 0x1000007, 0x1234567, 0x0ABCDEF, 0x1, 0x1, 0x0100401, 0x1040010, 0, CG_GOLD
        CONTEXT 1, 0x20040, 0x20250, 0x1, 0x3FFFF, 0x1, 0x1, 0x8050, 0xFF60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 2, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(5, 4, 3), CG_OVSF
        CONTEXT 3, 0x41, 0x402, 0x55, 0x3A5, 0x41, 0x402, 0x7, 0x100, OVSF_WORD(77, 8, 500), CG_GOLD + CG_OVSF + CG_FIB_A
        CONTEXT 4, 0x41, 0, 0x3, 0, 0x1, 0, 0x1, 0, 0, CG_GOLD + CG_ZERO
        CONTEXT 5, 0x41, 0, 0x5, 0, 0x1, 0, 0x2, 0, 0, 0
        CONTEXT 6, 0x12, 0x108, 0x11, 0x1AB, 0x10, 0x100, 0x3, 0x81, 0, CG_GOLD + CG_FIB_B
        CONTEXT 7, 0x1200000, 0x1000001, 0x1FFFFFF, 0x1000000, 0x1FFFFFF, 0x1555555, 0xAAAAAA, 0x0F0F0F, OVSF_WORD(3, 2, 0), CG_GOLD + CG_OVSF

        VCFG    CFG_CODE, CODES(0, 1, 2, 3, 4, 7, 3, 1)
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_B0, DESC0(0, 1, LINEAR, 1)
        li      a1, 0

# ONE with CTX, and the states read while it runs
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        li      a0, 256
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      s2, 0x08(t0)
        lw      s3, 0x08(t0)
        lw      s4, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(2)
        lw      s5, 0x20(t0)
        lw      s6, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      s7, 0x08(t0)
        lw      s8, 0x0C(t0)

# TWO with CTXB
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_S0, DESC0(256, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 3)
        li      a0, 256
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR

# ONE with COMP, plain and conjugated
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_S0, DESC0(512, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        li      a0, 128
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        VCFG    CFG_S0, DESC0(640, 2, LINEAR, 1)
        li      a1, CONJ_CODES
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# TWO with COMP, conjugated
        VCFG    CFG_S0, DESC0(768, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 3)
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR

# BCAST with CTX, CTXB and conjugated COMP
        li      a1, 0
        VCFG    CFG_A0, DESC0(300, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1024, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        li      a0, 200
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_S0, DESC0(1280, 2, LINEAR, 1)
        li      a0, 140
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_S0, DESC0(1536, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 3)
        li      a0, 160
        li      a1, CONJ_CODES
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR

# DESCR with CTX, conjugated COMP and CTXB at rate 2
        VCFG    CFG_A0, DESC0(700, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 100
        li      a1, 0
        VALU    OP_DESCR, LM_ONE + CS_CTX
        VCFG    CFG_CODE, CODES(3, 2, 1, 0, 4, 5, 6, 7)
        VCFG    CFG_S0, DESC0(128, 3, LINEAR, 1)
        li      a1, CONJ_CODES
        VALU    OP_DESCR, LM_ONE + CS_COMP
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_A0, DESC0(1000, 0, LINEAR, 2)
        VCFG    CFG_S0, DESC0(256, 3, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VALU    OP_DESCR, LM_ONE + CS_CTXB

# CORR at rate 1 and at rate 1/2, one or no chip a cycle
        VCFG    CFG_A0, DESC0(2000, 0, LINEAR, 4)
        VCFG    CFG_S0, DESC0(512, 3, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 1)
        li      a0, 64
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        VCFG    CFG_A0, DESC0(3000, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1024, 3, LINEAR, 4)
        VCFG    CFG_POST, POST(4, 0)
        li      a0, 32
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR

# State bits above the degree, SF fields of 0 and 12, and a jump with P = 0
        CONTEXT 5, 0x10, 0, 0x1F0, 0x7, 0x1F0, 0x7, 0x10, 0x5, OVSF_WORD(0x1FF, 12, 7), CG_GOLD + CG_OVSF
        CONTEXT 6, 0x12, 0x108, 0x11, 0x1AB, 0x10, 0x100, 0x3, 0x81, OVSF_WORD(3, 0, 0), CG_GOLD + CG_OVSF + CG_FIB_B
        CGSET   5, 0x24, 0x3
        CGSET   5, 0x28, 0x1234
        CGSET   5, 0x2C, 21
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_A0, DESC0(3500, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2048, 3, LINEAR, 1)
        li      a0, 40
        li      a1, 0
        VALU    OP_DESCR, LM_ONE + CS_CTXB
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_S0, DESC0(2100, 3, LINEAR, 1)
        VALU    OP_DESCR, LM_ONE + CS_CTXB

# States after the last step
        WAIT_RETIRED OPS

# Read-back in the three cycles after a write while idle
        li      t0, MBP_CGEN_CTX(2)
        li      t1, OVSF_WORD(9, 6, 300)
        sw      t1, 0x20(t0)
        lw      t2, 0x20(t0)
        lw      t3, 0x20(t0)
        lw      t4, 0x20(t0)
        li      t1, 0x155
        sw      t1, 0x08(t0)
        lw      t2, 0x08(t0)
        lw      t3, 0x08(t0)
        lw      t4, 0x08(t0)
        li      t1, 0x3C
        sw      t1, 0x14(t0)
        lw      t2, 0x14(t0)
        li      s1, 0
        li      s9, MBP_CGEN_CTX(0)
1:      lw      t1, 0x08(s9)
        lw      t2, 0x0C(s9)
        lw      t3, 0x20(s9)
        lw      t4, 0x30(s9)
        add     s1, s1, t1
        add     s1, s1, t2
        add     s1, s1, t3
        add     s1, s1, t4
        addi    s9, s9, 64
        li      t0, MBP_CGEN_CTX(8)
        bne     s9, t0, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x2C(t0)
        EXPECT  t1, 0, 4

        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
