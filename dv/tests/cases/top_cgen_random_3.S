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
        VCFG    CFG_A0, DESC0(1133, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x75dd67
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
        VCFG    CFG_A0, DESC0(496, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(32, 0)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x40498c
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
        VCFG    CFG_A0, DESC0(2637, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x703cff
        VCFG    CFG_S0, DESC0(64, 3, LINEAR, 1)
        li      a0, 51
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR

# Operation 3: CORR BCAST CS_CTX, 293 elements, P = 72
        VCFG    CFG_A0, DESC0(1843, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x8795ad
        VCFG    CFG_S0, DESC0(96, 2, LINEAR, 1)
        li      a0, 293
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x14(t0)

# Operation 4: CORR BCAST CS_CTXB, 239 elements, P = 72
        VCFG    CFG_A0, DESC0(3415, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(72, 2)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x917e39
        VCFG    CFG_S0, DESC0(115, 3, LINEAR, 1)
        li      a0, 239
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR

# Operation 5: CORR ONE CS_CTX, 4 elements, P = 32
        VCFG    CFG_A0, DESC0(3558, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(32, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x84600
        VCFG    CFG_S0, DESC0(267, 3, LINEAR, 1)
        li      a0, 4
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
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
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x4f4
        sw      t1, 0x4(t0)
        WAIT_RETIRED 6

# Operation 6: CORR TWO CS_CTX, 315 elements, P = 1
        VCFG    CFG_A0, DESC0(1027, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xcfc1d5
        VCFG    CFG_B0, DESC0(502, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 315
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x2
        sw      t1, 0x2c(t0)
        li      t2, 18
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 7: CORR ONE CS_CTX, 251 elements, P = 16
        VCFG    CFG_A0, DESC0(2223, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x9e3b16
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 251
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR

# Operation 8: CORR ONE CS_CTX, 66 elements, P = 0
        VCFG    CFG_A0, DESC0(408, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 0)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xf98573
        li      a0, 66
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR

# Operation 9: CORR TWO CS_CTXB, 82 elements, P = 12
        VCFG    CFG_A0, DESC0(2877, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x962c47
        VCFG    CFG_B0, DESC0(2491, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(120, 2, LINEAR, 1)
        li      a0, 82
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x18(t0)
        li      t2, 36
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x18(t0)

# Operation 10: CORR ONE CS_CTXB, 237 elements, P = 16
        VCFG    CFG_A0, DESC0(355, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(16, 4)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xd95a7
        VCFG    CFG_S0, DESC0(216, 2, LINEAR, 1)
        li      a0, 237
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x9
        sw      t1, 0x30(t0)
        li      t2, 35
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x16d
        sw      t1, 0x4(t0)
        li      t2, 2
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x3e80194
        sw      t1, 0x20(t0)

# Operation 11: DESCR ONE CS_COMP, 273 elements, P = 16
        VCFG    CFG_A0, DESC0(889, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xcfc661
        VCFG    CFG_S0, DESC0(328, 2, LINEAR, 1)
        li      a0, 273
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xb5
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x5bba05
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x4(t0)
        li      t2, 8
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 12: CORR BCAST CS_CTXB, 298 elements, P = 72
        VCFG    CFG_A0, DESC0(727, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x1b538e
        VCFG    CFG_S0, DESC0(601, 2, LINEAR, 1)
        li      a0, 298
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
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

# Operation 13: CORR TWO CS_COMP, 84 elements, P = 16
        VCFG    CFG_A0, DESC0(3962, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(16, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xe5bc17
        VCFG    CFG_B0, DESC0(1223, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(801, 2, LINEAR, 1)
        li      a0, 84
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR

# Operation 14: CORR TWO CS_COMP, 266 elements, P = 32
        VCFG    CFG_A0, DESC0(1524, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xc08680
        VCFG    CFG_B0, DESC0(1631, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(881, 2, LINEAR, 1)
        li      a0, 266
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x130c155
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x10(t0)
        li      t2, 31
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x5c47c906
        sw      t1, 0x2c(t0)
        li      t2, 31
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 15: CORR ONE CS_CTXB, 247 elements, P = 4
        VCFG    CFG_A0, DESC0(227, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(4, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xdb4d58
        VCFG    CFG_S0, DESC0(1009, 2, LINEAR, 1)
        li      a0, 247
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR

# Operation 16: CORR ONE CS_CTX, 37 elements, P = 4
        VCFG    CFG_A0, DESC0(2082, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(4, 1)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xc69ae2
        VCFG    CFG_S0, DESC0(1497, 2, LINEAR, 1)
        li      a0, 37
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1b799d6
        sw      t1, 0x28(t0)
        li      t2, 17
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 17: DESCR ONE CS_CTX, 162 elements, P = 2
        VCFG    CFG_A0, DESC0(745, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(2, 0)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x17b768
        VCFG    CFG_S0, DESC0(1569, 2, LINEAR, 1)
        li      a0, 162
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x177db28
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x6fa
        sw      t1, 0x2c(t0)

# Operation 18: DESCR ONE CS_COMP, 301 elements, P = 32
        VCFG    CFG_A0, DESC0(1027, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(32, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x1e825d
        VCFG    CFG_S0, DESC0(1731, 2, LINEAR, 1)
        li      a0, 301
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR

# Operation 19: CORR ONE CS_CTXB, 272 elements, P = 8
        VCFG    CFG_A0, DESC0(3065, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x4ba81e
        VCFG    CFG_S0, DESC0(2032, 2, LINEAR, 1)
        li      a0, 272
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        WAIT_RETIRED 20

# Operation 20: CORR TWO CS_COMP, 291 elements, P = 1
        VCFG    CFG_A0, DESC0(4045, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xf3ce8
        VCFG    CFG_B0, DESC0(2411, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 291
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xe891da
        sw      t1, 0x28(t0)
        li      t2, 36
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 21: DESCR ONE CS_CTXB, 307 elements, P = 16
        VCFG    CFG_A0, DESC0(2462, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(16, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x7b7cc3
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 307
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xc
        sw      t1, 0x2c(t0)

# Operation 22: CORR TWO CS_CTXB, 53 elements, P = 8
        VCFG    CFG_A0, DESC0(3140, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 0)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xac7c6
        VCFG    CFG_B0, DESC0(3921, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(307, 3, LINEAR, 1)
        li      a0, 53
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x18(t0)

# Operation 23: CORR ONE CS_CTXB, 256 elements, P = 1
        VCFG    CFG_A0, DESC0(2215, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 4)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xae7597
        VCFG    CFG_S0, DESC0(403, 3, LINEAR, 1)
        li      a0, 256
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x9
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x2c(t0)
        li      t2, 39
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x30(t0)
        li      t2, 34
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1bcb506
        sw      t1, 0xc(t0)
        li      t2, 19
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 24: DESCR ONE CS_CTXB, 210 elements, P = 16
        VCFG    CFG_A0, DESC0(2536, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xe54cba
        VCFG    CFG_S0, DESC0(2451, 3, LINEAR, 1)
        li      a0, 210
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR

# Operation 25: CORR BCAST CS_COMP, 3 elements, P = 64
        VCFG    CFG_A0, DESC0(1915, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(64, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x860d40
        VCFG    CFG_S0, DESC0(2661, 3, LINEAR, 1)
        li      a0, 3
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0xc(t0)
        li      t2, 33
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 26: CORR TWO CS_CTX, 291 elements, P = 8
        VCFG    CFG_A0, DESC0(1250, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(8, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xcad921
        VCFG    CFG_B0, DESC0(726, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(2661, 3, LINEAR, 1)
        li      a0, 291
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR

# Operation 27: CORR ONE CS_COMP, 41 elements, P = 32
        VCFG    CFG_A0, DESC0(154, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x540e90
        VCFG    CFG_S0, DESC0(3237, 3, LINEAR, 1)
        li      a0, 41
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x24(t0)

# Operation 28: DESCR ONE CS_CTX, 177 elements, P = 4
        VCFG    CFG_A0, DESC0(1638, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 3)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x7c2913
        VCFG    CFG_S0, DESC0(3245, 3, LINEAR, 1)
        li      a0, 177
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        WAIT_RETIRED 29

# Operation 29: CORR TWO CS_CTX, 104 elements, P = 2
        VCFG    CFG_A0, DESC0(4072, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(2, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x899562
        VCFG    CFG_B0, DESC0(3457, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 104
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xc1d
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xb
        sw      t1, 0x2c(t0)
        li      t2, 24
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xcdb9f0
        sw      t1, 0x24(t0)
        li      t2, 1
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 30: CORR TWO CS_CTXB, 75 elements, P = 32
        VCFG    CFG_A0, DESC0(1599, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x5b0ac
        VCFG    CFG_B0, DESC0(1398, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 75
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x385b02
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x2e56
        sw      t1, 0x0(t0)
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

# Operation 31: DESCR ONE CS_CTXB, 320 elements, P = 1
        VCFG    CFG_A0, DESC0(1015, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xceb5c8
        VCFG    CFG_S0, DESC0(32, 2, LINEAR, 1)
        li      a0, 320
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa10
        sw      t1, 0x2c(t0)

# Operation 32: CORR ONE CS_COMP, 224 elements, P = 1
        VCFG    CFG_A0, DESC0(29, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(1, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xae4b09
        VCFG    CFG_S0, DESC0(352, 2, LINEAR, 1)
        li      a0, 224
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Operation 33: DESCR ONE CS_CTX, 248 elements, P = 0
        VCFG    CFG_A0, DESC0(2713, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x570921
        VCFG    CFG_S0, DESC0(832, 3, LINEAR, 1)
        li      a0, 248
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x14353e7
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x8(t0)

# Operation 34: DESCR ONE CS_CTXB, 282 elements, P = 12
        VCFG    CFG_A0, DESC0(3299, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(12, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xd5eda2
        VCFG    CFG_S0, DESC0(1080, 3, LINEAR, 1)
        li      a0, 282
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x1c(t0)
        li      t2, 31
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 35: CORR ONE CS_COMP, 312 elements, P = 16
        VCFG    CFG_A0, DESC0(350, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(16, 1)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xb5f041
        VCFG    CFG_S0, DESC0(1362, 3, LINEAR, 1)
        li      a0, 312
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xe7301fc
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x10
        sw      t1, 0x30(t0)

# Operation 36: DESCR ONE CS_CTXB, 55 elements, P = 12
        VCFG    CFG_A0, DESC0(2550, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(12, 0)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x14b525
        VCFG    CFG_S0, DESC0(1514, 3, LINEAR, 1)
        li      a0, 55
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x28(t0)
        li      t2, 1
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 37: DESCR ONE CS_CTXB, 108 elements, P = 4
        VCFG    CFG_A0, DESC0(3437, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(4, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xc9e463
        VCFG    CFG_S0, DESC0(1569, 3, LINEAR, 1)
        li      a0, 108
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x19
        sw      t1, 0x0(t0)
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

# Operation 38: CORR BCAST CS_CTXB, 208 elements, P = 128
        VCFG    CFG_A0, DESC0(3650, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(128, 0)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xd5db63
        VCFG    CFG_S0, DESC0(1677, 3, LINEAR, 1)
        li      a0, 208
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x7
        sw      t1, 0x2c(t0)
        li      t2, 5
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xc0e
        sw      t1, 0x2c(t0)
        li      t2, 36
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x224e62
        sw      t1, 0x28(t0)

# Operation 39: DESCR ONE CS_CTXB, 33 elements, P = 12
        VCFG    CFG_A0, DESC0(3529, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x403da7
        VCFG    CFG_S0, DESC0(1741, 3, LINEAR, 1)
        li      a0, 33
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x20(t0)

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
