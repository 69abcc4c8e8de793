# ============================================================================
# top_cgen_jump.S  Phase jumps and state writes in the middle of vectors
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            4

# x^N mod p of the contexts' polynomials
        .equ    J0A_10000,      0x132B7C2
        .equ    J0B_10000,      0x0F5DEC8
        .equ    J0A_333,        0x0982989
        .equ    J0B_333,        0x0827F0F
        .equ    J1A_1000003,    0x000BB70
        .equ    J1B_1000003,    0x003881F
        .equ    J3A_77,         0x000002D
        .equ    J3B_77,         0x0000577
        .equ    J6A_40000,      0x0000011
        .equ    J6B_40000,      0x0000198

        .text
        .globl  main
main:
        mv      s0, ra

        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU

        CONTEXT 0, 0x1000004, 0x1000007, 0x1234567, 0x0ABCDEF, 0x1, 0x1, 0x0100401, 0x1040010, 0, CG_GOLD
        CONTEXT 1, 0x20040, 0x20250, 0x1, 0x3FFFF, 0x1, 0x1, 0x8050, 0xFF60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        CONTEXT 2, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(5, 4, 3), CG_OVSF
        CONTEXT 3, 0x41, 0x402, 0x55, 0x3A5, 0x41, 0x402, 0x7, 0x100, OVSF_WORD(77, 8, 500), CG_GOLD + CG_OVSF + CG_FIB_A
        CONTEXT 6, 0x12, 0x108, 0x11, 0x1AB, 0x10, 0x100, 0x3, 0x81, 0, CG_GOLD + CG_FIB_B
        CGSET   0, 0x24, J0A_10000
        CGSET   0, 0x28, J0B_10000
        CGSET   1, 0x24, J1A_1000003
        CGSET   1, 0x28, J1B_1000003
        CGSET   3, 0x24, J3A_77
        CGSET   3, 0x28, J3B_77
        CGSET   6, 0x24, J6A_40000
        CGSET   6, 0x28, J6B_40000

        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_B0, DESC0(0, 1, LINEAR, 1)
        li      a1, 0

# Jumps of three contexts and a state write while a long CORR runs
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        li      a0, 2048
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      s1, 40
1:      addi    s1, s1, -1
        bnez    s1, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 10000
        sw      t1, 0x2C(t0)
        lw      s2, 0x08(t0)
        lw      s3, 0x08(t0)
        lw      s4, 0x08(t0)
        lw      s5, 0x08(t0)
        li      s1, 25
1:      addi    s1, s1, -1
        bnez    s1, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 1000003
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 77
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x0A
        sw      t1, 0x08(t0)
        li      t1, 40000
        sw      t1, 0x2C(t0)

# A jump in TWO mode, and a jump of an OVSF counter
        VCFG    CFG_S0, DESC0(2048, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 3)
        li      a0, 512
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        CGSET   0, 0x24, J0A_333
        CGSET   0, 0x28, J0B_333
        WAIT_RETIRED 1
        li      s1, 20
1:      addi    s1, s1, -1
        bnez    s1, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 333
        sw      t1, 0x2C(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 5
        sw      t1, 0x2C(t0)

# A jump in BCAST mode
        VCFG    CFG_A0, DESC0(100, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        li      a0, 600
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        WAIT_RETIRED 2
        li      s1, 100
1:      addi    s1, s1, -1
        bnez    s1, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 333
        sw      t1, 0x2C(t0)

# A jump while idle, read in the three cycles after it
        WAIT_RETIRED 3
        li      t0, MBP_CGEN_CTX(1)
        sw      t1, 0x2C(t0)
        lw      s6, 0x08(t0)
        lw      s7, 0x0C(t0)
        lw      s8, 0x20(t0)
        lw      s9, 0x08(t0)
        lw      s10, 0x0C(t0)

# DESCR after the jumps
        VCFG    CFG_A0, DESC0(1000, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2048, 3, LINEAR, 1)
        li      a0, 256
        VALU    OP_DESCR, LM_ONE + CS_CTX
        WAIT_RETIRED OPS
        li      s9, MBP_CGEN_CTX(0)
1:      lw      t1, 0x08(s9)
        lw      t2, 0x0C(s9)
        lw      t3, 0x20(s9)
        addi    s9, s9, 64
        li      t0, MBP_CGEN_CTX(8)
        bne     s9, t0, 1b

        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
