# ============================================================================
# top_cgen_random_3.S  Random context codes, made by gen_top_cgen_random.py
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100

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

# Random start of every context
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x4858d
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1795b9
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1405e69
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1296571
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x218cff
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1361124
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x6bdf4
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d150a5
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x84f01ac
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x11a0071
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x77fa3a
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x6
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x5e7c9
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x27
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1450c74
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x4da172
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1bc706f
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1da071b
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x10bde68
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xc7a5c9
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1570017b
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x18df1b4
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x20c8ba
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x71e
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x0
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1bb2662
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x89f2f2
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xf20c2b
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1308302
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x17009b0
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d71ec4
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x16dc01c1
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1938300
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d79a3e
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x9
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xfb67
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x118f
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x125fbb
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x459db5
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xfd615b
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x6f18e9
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x84161d
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1ee5369
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x18ed0158
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x140d80b
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1b5e020
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x9
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xaceaa
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x6564
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x76fb5c
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1cef388
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xac6c76
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x15d2cc3
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d4daaa
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1db9ec2
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1fb8000e
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1362df0
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x157b12a
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x12
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x79e68
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1b
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x14f9f29
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x6c1892
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x144156a
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1a9c883
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1f9e493
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x125a608
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x3f90088
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x207de7
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xf6c8e3
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1b
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1ccf
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x0
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1cb5030
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x4d311e
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xa4dde
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x9678e9
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xdab253
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1899f17
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x16300d4
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x135c10b
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x13aa401
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x18
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xc68
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x302
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x78cea4
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1ff3c90
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x127046
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x9e8d12
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x3b402
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x2768b4
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1e510037
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x650fa0
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1f15f18
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x9
        sw      t1, 0x30(t0)

# Operation 0: CORR BCAST CS_CTX, 175 elements, P = 72
        VCFG    CFG_A0, DESC0(3094, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 3)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xdeb135
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 175
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x144d008a
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa84dd
        sw      t1, 0x0(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x551b7f9d
        sw      t1, 0x2c(t0)

# Operation 1: CORR TWO CS_COMP, 144 elements, P = 32
        VCFG    CFG_A0, DESC0(174, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(32, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xa0c299
        VCFG    CFG_B0, DESC0(3738, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 144
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x5
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1ad
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x19b8cad
        sw      t1, 0x28(t0)
        li      t2, 21
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 2: DESCR ONE CS_CTXB, 51 elements, P = 1
        VCFG    CFG_A0, DESC0(2734, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xcf4cc2
        VCFG    CFG_S0, DESC0(64, 3, LINEAR, 2)
        li      a0, 51
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR

# Operation 3: CORR BCAST CS_CTX, 293 elements, P = 72
        VCFG    CFG_A0, DESC0(990, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x50ad12
        VCFG    CFG_S0, DESC0(96, 2, LINEAR, 1)
        li      a0, 293
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x28(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x957989
        sw      t1, 0x18(t0)

# Operation 4: CORR TWO CS_CTXB, 215 elements, P = 8
        VCFG    CFG_A0, DESC0(291, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(8, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x331716
        VCFG    CFG_B0, DESC0(38, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(166, 3, LINEAR, 4)
        li      a0, 215
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1b91a9b
        sw      t1, 0xc(t0)
        li      t2, 38
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x0
        sw      t1, 0x2c(t0)
        li      t2, 33
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x18(t0)

# Operation 5: DESCR ONE CS_COMP, 63 elements, P = 2
        VCFG    CFG_A0, DESC0(1958, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(2, 0)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xda192
        VCFG    CFG_S0, DESC0(288, 2, LINEAR, 2)
        li      a0, 63
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x7a299d74
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x3e93c1
        sw      t1, 0xc(t0)

# Operation 6: CORR ONE CS_CTX, 142 elements, P = 2
        VCFG    CFG_A0, DESC0(3993, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(2, 4)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xcc855
        VCFG    CFG_S0, DESC0(414, 2, LINEAR, 1)
        li      a0, 142
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xf2100d8
        sw      t1, 0x20(t0)

# Operation 7: CORR ONE CS_CTX, 25 elements, P = 1
        VCFG    CFG_A0, DESC0(3955, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 0)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x83f18d
        VCFG    CFG_S0, DESC0(982, 2, LINEAR, 1)
        li      a0, 25
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x62c
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1f9de1e
        sw      t1, 0xc(t0)

# Operation 8: DESCR ONE CS_COMP, 3 elements, P = 16
        VCFG    CFG_A0, DESC0(1462, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(16, 0)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x75f828
        VCFG    CFG_S0, DESC0(1182, 2, LINEAR, 1)
        li      a0, 3
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR

# Operation 9: CORR TWO CS_CTX, 192 elements, P = 32
        VCFG    CFG_A0, DESC0(3444, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(32, 3)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x496be
        VCFG    CFG_B0, DESC0(2007, 1, LINEAR, -1)
        VCFG    CFG_S0, DESC0(1185, 2, LINEAR, 2)
        li      a0, 192
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x16d
        sw      t1, 0x4(t0)
        li      t2, 2
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x3e80194
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xa
        sw      t1, 0x30(t0)
        li      t2, 38
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 10: CORR TWO CS_CTX, 122 elements, P = 16
        VCFG    CFG_A0, DESC0(813, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xd1c73e
        VCFG    CFG_B0, DESC0(192, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1377, 2, LINEAR, 1)
        li      a0, 122
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR

# Operation 11: DESCR ONE CS_CTX, 248 elements, P = 8
        VCFG    CFG_A0, DESC0(727, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(8, 0)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x1b538e
        VCFG    CFG_S0, DESC0(1489, 2, LINEAR, 2)
        li      a0, 248
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x5c604c
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x28(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x658a2d34
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x18(t0)

# Operation 12: CORR TWO CS_COMP, 84 elements, P = 16
        VCFG    CFG_A0, DESC0(1279, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x299f10
        VCFG    CFG_B0, DESC0(785, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(1830, 3, LINEAR, 4)
        li      a0, 84
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x45c71e
        sw      t1, 0x8(t0)
        li      t2, 13
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1de9cb0
        sw      t1, 0x14(t0)
        li      t2, 35
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x130c155
        sw      t1, 0x18(t0)

# Operation 13: CORR TWO CS_CTX, 159 elements, P = 0
        VCFG    CFG_A0, DESC0(3135, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 1)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x91e43d
        VCFG    CFG_B0, DESC0(2952, 1, LINEAR, 1)
        li      a0, 159
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0xc(t0)

# Operation 14: CORR BCAST CS_COMP, 16 elements, P = 72
        VCFG    CFG_A0, DESC0(3278, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xe93045
        VCFG    CFG_S0, DESC0(1985, 2, LINEAR, 1)
        li      a0, 16
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x10(t0)
        li      t2, 13
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 15: CORR ONE CS_CTX, 320 elements, P = 0
        VCFG    CFG_A0, DESC0(368, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x6c5d14
        li      a0, 320
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR

# Operation 16: DESCR ONE CS_CTXB, 151 elements, P = 0
        VCFG    CFG_A0, DESC0(2757, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x55b594
        VCFG    CFG_S0, DESC0(1985, 2, LINEAR, 4)
        li      a0, 151
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x149e225
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1c4300a3
        sw      t1, 0x20(t0)
        li      t2, 28
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x31801d1
        sw      t1, 0x20(t0)

# Operation 17: CORR BCAST CS_CTXB, 232 elements, P = 72
        VCFG    CFG_A0, DESC0(877, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(72, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xaab8cd
        VCFG    CFG_S0, DESC0(2150, 3, LINEAR, 2)
        li      a0, 232
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xadb
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x10
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x2431c216
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x5fb1bd
        sw      t1, 0x28(t0)

# Operation 18: CORR ONE CS_COMP, 37 elements, P = 1
        VCFG    CFG_A0, DESC0(3210, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x440e7c
        VCFG    CFG_S0, DESC0(2438, 3, LINEAR, 1)
        li      a0, 37
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x5aa6e949
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x12
        sw      t1, 0x4(t0)
        li      t2, 7
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 19: CORR BCAST CS_COMP, 59 elements, P = 64
        VCFG    CFG_A0, DESC0(3413, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(64, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x9787d3
        VCFG    CFG_S0, DESC0(2589, 2, LINEAR, 1)
        li      a0, 59
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1230128
        sw      t1, 0x8(t0)
        li      t2, 17
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x18(t0)
        WAIT_RETIRED 20

# Operation 20: CORR TWO CS_COMP, 256 elements, P = 8
        VCFG    CFG_A0, DESC0(247, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(8, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xba11d1
        VCFG    CFG_B0, DESC0(19, 1, LINEAR, -1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 4)
        li      a0, 256
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x75e58532
        sw      t1, 0x2c(t0)
        li      t2, 34
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 21: DESCR ONE CS_COMP, 229 elements, P = 1
        VCFG    CFG_A0, DESC0(1250, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xcad921
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 2)
        li      a0, 229
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x3bc10191
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xa56fa8
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x29393b
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x2c(t0)

# Operation 22: CORR ONE CS_CTX, 104 elements, P = 16
        VCFG    CFG_A0, DESC0(3973, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xc9717e
        VCFG    CFG_S0, DESC0(458, 3, LINEAR, 1)
        li      a0, 104
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x2c(t0)
        li      t2, 32
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x6ad01b4
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xc1d
        sw      t1, 0x2c(t0)

# Operation 23: CORR TWO CS_CTX, 133 elements, P = 12
        VCFG    CFG_A0, DESC0(3667, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x98b288
        VCFG    CFG_B0, DESC0(3291, 1, LINEAR, -1)
        VCFG    CFG_S0, DESC0(506, 3, LINEAR, 2)
        li      a0, 133
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR

# Operation 24: CORR TWO CS_CTXB, 75 elements, P = 32
        VCFG    CFG_A0, DESC0(1303, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x2bb72f
        VCFG    CFG_B0, DESC0(3307, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(858, 3, LINEAR, 1)
        li      a0, 75
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR

# Operation 25: DESCR ONE CS_COMP, 88 elements, P = 32
        VCFG    CFG_A0, DESC0(489, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(32, 0)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x72b1a2
        VCFG    CFG_S0, DESC0(890, 3, LINEAR, 1)
        li      a0, 88
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x0(t0)
        li      t2, 3
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x7bae1d
        sw      t1, 0xc(t0)
        li      t2, 31
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1dbbf8b7
        sw      t1, 0x2c(t0)

# Operation 26: DESCR ONE CS_CTX, 150 elements, P = 8
        VCFG    CFG_A0, DESC0(2462, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(8, 3)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x8fa5b7
        VCFG    CFG_S0, DESC0(978, 3, LINEAR, 4)
        li      a0, 150
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 27: CORR BCAST CS_CTXB, 164 elements, P = 64
        VCFG    CFG_A0, DESC0(732, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x1ad361
        VCFG    CFG_S0, DESC0(1578, 3, LINEAR, 4)
        li      a0, 164
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR

# Operation 28: DESCR ONE CS_COMP, 20 elements, P = 32
        VCFG    CFG_A0, DESC0(2713, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x570921
        VCFG    CFG_S0, DESC0(1962, 3, LINEAR, 1)
        li      a0, 20
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x14353e7
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x8(t0)

# Operation 29: DESCR ONE CS_CTXB, 282 elements, P = 12
        VCFG    CFG_A0, DESC0(1430, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xec6ab2
        VCFG    CFG_S0, DESC0(1982, 3, LINEAR, 4)
        li      a0, 282
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x18f160e
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x8
        sw      t1, 0x2c(t0)

# Operation 30: CORR BCAST CS_COMP, 200 elements, P = 72
        VCFG    CFG_A0, DESC0(1406, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x178d0e
        VCFG    CFG_S0, DESC0(2048, 2, LINEAR, 1)
        li      a0, 200
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1ce603
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x10
        sw      t1, 0x30(t0)

# Operation 31: DESCR ONE CS_CTXB, 55 elements, P = 12
        VCFG    CFG_A0, DESC0(902, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xd269ff
        VCFG    CFG_S0, DESC0(2168, 2, LINEAR, 2)
        li      a0, 55
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x28(t0)
        li      t2, 1
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 32: DESCR ONE CS_CTXB, 108 elements, P = 4
        VCFG    CFG_A0, DESC0(2612, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(4, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x77ad16
        VCFG    CFG_S0, DESC0(2278, 2, LINEAR, 4)
        li      a0, 108
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x9
        sw      t1, 0x2c(t0)
        li      t2, 7
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x10(t0)
        li      t2, 30
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x9d8c41ea
        sw      t1, 0x2c(t0)
        li      t2, 32
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xe4253b
        sw      t1, 0x28(t0)

# Operation 33: CORR BCAST CS_CTXB, 196 elements, P = 64
        VCFG    CFG_A0, DESC0(3802, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x5770e1
        VCFG    CFG_S0, DESC0(2710, 2, LINEAR, 1)
        li      a0, 196
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x20(t0)

# Operation 34: CORR BCAST CS_CTX, 312 elements, P = 128
        VCFG    CFG_A0, DESC0(2871, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 0)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x3c73b4
        VCFG    CFG_S0, DESC0(2838, 2, LINEAR, 1)
        li      a0, 312
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x2a4
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1ce6216
        sw      t1, 0xc(t0)

# Operation 35: CORR TWO CS_CTXB, 302 elements, P = 0
        VCFG    CFG_A0, DESC0(1512, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xb8ec81
        VCFG    CFG_B0, DESC0(1234, 1, LINEAR, 1)
        li      a0, 302
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xa3
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x325d6886
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x4ca
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x7
        sw      t1, 0x2c(t0)
        WAIT_RETIRED 36

# Operation 36: CORR TWO CS_COMP, 192 elements, P = 2
        VCFG    CFG_A0, DESC0(3794, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(2, 3)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x5c163c
        VCFG    CFG_B0, DESC0(2362, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 2)
        li      a0, 192
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR

# Operation 37: CORR TWO CS_CTXB, 126 elements, P = 0
        VCFG    CFG_A0, DESC0(1221, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x2a6d3d
        VCFG    CFG_B0, DESC0(411, 1, LINEAR, 1)
        li      a0, 126
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1f55e61
        sw      t1, 0x14(t0)

# Operation 38: CORR ONE CS_CTX, 143 elements, P = 16
        VCFG    CFG_A0, DESC0(768, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x430031
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 143
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x14(t0)
        li      t2, 28
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x54c909
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x2c(t0)

# Operation 39: CORR BCAST CS_CTXB, 284 elements, P = 64
        VCFG    CFG_A0, DESC0(1382, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x7c5ec4
        VCFG    CFG_S0, DESC0(64, 3, LINEAR, 1)
        li      a0, 284
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x107cdfc
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xa
        sw      t1, 0x2c(t0)
        li      t2, 36
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xe36294
        sw      t1, 0x14(t0)

        WAIT_RETIRED 40
        li      s1, 0
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x8(t0)
        add     s1, s1, t1
        lw      t1, 0xc(t0)
        add     s1, s1, t1
        lw      t1, 0x20(t0)
        add     s1, s1, t1
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x8(t0)
        add     s1, s1, t1
        lw      t1, 0xc(t0)
        add     s1, s1, t1
        lw      t1, 0x20(t0)
        add     s1, s1, t1
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x8(t0)
        add     s1, s1, t1
        lw      t1, 0xc(t0)
        add     s1, s1, t1
        lw      t1, 0x20(t0)
        add     s1, s1, t1
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x8(t0)
        add     s1, s1, t1
        lw      t1, 0xc(t0)
        add     s1, s1, t1
        lw      t1, 0x20(t0)
        add     s1, s1, t1
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x8(t0)
        add     s1, s1, t1
        lw      t1, 0xc(t0)
        add     s1, s1, t1
        lw      t1, 0x20(t0)
        add     s1, s1, t1
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x8(t0)
        add     s1, s1, t1
        lw      t1, 0xc(t0)
        add     s1, s1, t1
        lw      t1, 0x20(t0)
        add     s1, s1, t1
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x8(t0)
        add     s1, s1, t1
        lw      t1, 0xc(t0)
        add     s1, s1, t1
        lw      t1, 0x20(t0)
        add     s1, s1, t1
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x8(t0)
        add     s1, s1, t1
        lw      t1, 0xc(t0)
        add     s1, s1, t1
        lw      t1, 0x20(t0)
        add     s1, s1, t1

        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
