# ============================================================================
# top_cgen_random_2.S  Random context codes, made by gen_top_cgen_random.py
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
        li      t1, 0x4
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x0
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1abc682
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x569220
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x178d10e
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x19e3045
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x156e6e7
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1b529c7
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1368009d
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x6ca7f1
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x136aeb7
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x68dc
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1dc38f5
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1fd58fd
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x104a47d
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1e61729
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xbe7eaf
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1169e5f
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1df159a
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1cd800e3
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1264ac
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1bdf808
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x0
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x2d8e
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x25437
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x11efb36
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x5ad8f2
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x78e52a
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x76118d
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xc3720
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x5a7b0a
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x45500a6
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1053491
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1053c0f
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xb
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x7f
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x6f00
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x10cfcbc
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1d02d0a
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1d12409
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x18698ed
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xba7fb3
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x19459cd
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xb9b012f
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1f6428f
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1b7ca7f
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1a
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x36e2
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x30f8ac
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x7ff31f
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xfae31a
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x8ee67d
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d98396
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xff026e
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1006e3d
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x152b0107
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1c40509
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xe8ccf7
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1c
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1eb9ac6
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xbe49
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x151596a
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x719136
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1e195dd
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xa63ac8
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1a11e37
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1662e40
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1c0501ab
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1d0dd93
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x13b91b6
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x8
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x7d4
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x31fd7
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x109163b
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x103c441
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x14d8630
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x13b4b36
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x12d0716
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xd0371e
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xfa6009f
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x10616a9
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xbbb2c3
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x19
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xdce
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x0
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1a14f7a
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x61ff89
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1fe7fc6
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x17d5429
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x365a33
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1e15a5
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x8b10126
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x12ef358
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x740714
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x15
        sw      t1, 0x30(t0)

# Operation 0: DESCR ONE CS_COMP, 71 elements, P = 8
        VCFG    CFG_A0, DESC0(494, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 3)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xe8a35
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 71
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1
        sw      t1, 0x2c(t0)
        li      t2, 5
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x5
        sw      t1, 0x2c(t0)
        li      t2, 11
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 1: CORR BCAST CS_COMP, 2 elements, P = 72
        VCFG    CFG_A0, DESC0(2030, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x112ff
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 2
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x7e
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x2fd928
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x0(t0)

# Operation 2: CORR ONE CS_COMP, 301 elements, P = 16
        VCFG    CFG_A0, DESC0(1178, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x4307c6
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 2)
        li      a0, 301
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Operation 3: CORR ONE CS_COMP, 31 elements, P = 8
        VCFG    CFG_A0, DESC0(1320, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 1)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x74115c
        VCFG    CFG_S0, DESC0(71, 2, LINEAR, 1)
        li      a0, 31
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a6b86a7
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x475
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x68a
        sw      t1, 0x2c(t0)
        li      t2, 33
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 4: CORR ONE CS_CTX, 53 elements, P = 0
        VCFG    CFG_A0, DESC0(861, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x854efa
        li      a0, 53
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x6cc636
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x329a5
        sw      t1, 0x0(t0)
        li      t2, 7
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 5: CORR TWO CS_CTXB, 11 elements, P = 1
        VCFG    CFG_A0, DESC0(2372, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x4e0cb
        VCFG    CFG_B0, DESC0(3377, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(95, 2, LINEAR, 2)
        li      a0, 11
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR

# Operation 6: CORR BCAST CS_CTX, 233 elements, P = 64
        VCFG    CFG_A0, DESC0(3795, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(64, 1)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x15d31
        VCFG    CFG_S0, DESC0(288, 3, LINEAR, 4)
        li      a0, 233
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR

# Operation 7: CORR BCAST CS_CTX, 114 elements, P = 72
        VCFG    CFG_A0, DESC0(3058, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 3)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x23c11b
        VCFG    CFG_S0, DESC0(447, 2, LINEAR, 1)
        li      a0, 114
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x162a35a
        sw      t1, 0xc(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x2c(t0)

# Operation 8: CORR TWO CS_CTX, 193 elements, P = 8
        VCFG    CFG_A0, DESC0(3432, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(8, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x650936
        VCFG    CFG_B0, DESC0(1897, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(487, 2, LINEAR, 4)
        li      a0, 193
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11
        sw      t1, 0x30(t0)
        li      t2, 37
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xf
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x30(t0)
        li      t2, 3
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 9: DESCR ONE CS_CTXB, 201 elements, P = 4
        VCFG    CFG_A0, DESC0(3595, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(4, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x1cb0a3
        VCFG    CFG_S0, DESC0(960, 3, LINEAR, 2)
        li      a0, 201
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3fa4502f
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x7
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x190cd39
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x0
        sw      t1, 0x30(t0)

# Operation 10: CORR TWO CS_COMP, 29 elements, P = 32
        VCFG    CFG_A0, DESC0(2078, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(32, 3)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x5c2ff4
        VCFG    CFG_B0, DESC0(2709, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1362, 3, LINEAR, 4)
        li      a0, 29
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xc3de54
        sw      t1, 0x28(t0)

# Operation 11: CORR ONE CS_CTXB, 239 elements, P = 32
        VCFG    CFG_A0, DESC0(773, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(32, 0)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xf1777e
        VCFG    CFG_S0, DESC0(1362, 3, LINEAR, 1)
        li      a0, 239
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x94897966
        sw      t1, 0x2c(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x6f34b4d4
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1f1dc8e
        sw      t1, 0xc(t0)

# Operation 12: DESCR ONE CS_CTX, 250 elements, P = 1
        VCFG    CFG_A0, DESC0(2743, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(1, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xe0a546
        VCFG    CFG_S0, DESC0(1418, 3, LINEAR, 4)
        li      a0, 250
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 13: CORR BCAST CS_CTXB, 90 elements, P = 72
        VCFG    CFG_A0, DESC0(443, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x61b4b1
        VCFG    CFG_S0, DESC0(2023, 2, LINEAR, 1)
        li      a0, 90
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x77a70061
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x907
        sw      t1, 0x2c(t0)

# Operation 14: CORR TWO CS_CTXB, 70 elements, P = 32
        VCFG    CFG_A0, DESC0(628, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(32, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x4dde0a
        VCFG    CFG_B0, DESC0(2733, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(2039, 2, LINEAR, 2)
        li      a0, 70
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xc841a4
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x28(t0)
        li      t2, 3
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x20(t0)
        li      t2, 18
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 15: DESCR ONE CS_CTX, 59 elements, P = 16
        VCFG    CFG_A0, DESC0(1750, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x13cf8a
        VCFG    CFG_S0, DESC0(2103, 2, LINEAR, 2)
        li      a0, 59
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xde9
        sw      t1, 0x2c(t0)
        li      t2, 9
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x7
        sw      t1, 0x2c(t0)
        li      t2, 24
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 16: DESCR ONE CS_CTX, 71 elements, P = 4
        VCFG    CFG_A0, DESC0(3278, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xe0eab4
        VCFG    CFG_S0, DESC0(2221, 2, LINEAR, 4)
        li      a0, 71
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x157607a
        sw      t1, 0x28(t0)
        li      t2, 20
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1ea5944
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xa137da
        sw      t1, 0x8(t0)

# Operation 17: DESCR ONE CS_CTX, 55 elements, P = 12
        VCFG    CFG_A0, DESC0(631, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x8aed7f
        VCFG    CFG_S0, DESC0(2418, 3, LINEAR, 2)
        li      a0, 55
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1468e82
        sw      t1, 0x1c(t0)

# Operation 18: CORR ONE CS_CTXB, 50 elements, P = 2
        VCFG    CFG_A0, DESC0(2714, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(2, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x6b9f2c
        VCFG    CFG_S0, DESC0(2505, 2, LINEAR, 1)
        li      a0, 50
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xb
        sw      t1, 0x2c(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xa5e
        sw      t1, 0x2c(t0)

# Operation 19: DESCR ONE CS_CTX, 92 elements, P = 1
        VCFG    CFG_A0, DESC0(2227, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x85e2ad
        VCFG    CFG_S0, DESC0(2528, 3, LINEAR, 4)
        li      a0, 92
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x6
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x116d9e6
        sw      t1, 0x14(t0)

# Operation 20: CORR BCAST CS_COMP, 277 elements, P = 128
        VCFG    CFG_A0, DESC0(3723, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(128, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x62d0a2
        VCFG    CFG_S0, DESC0(2705, 2, LINEAR, 4)
        li      a0, 277
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR

# Operation 21: CORR TWO CS_COMP, 67 elements, P = 1
        VCFG    CFG_A0, DESC0(633, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x752b5c
        VCFG    CFG_B0, DESC0(72, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(2896, 3, LINEAR, 1)
        li      a0, 67
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR

# Operation 22: CORR ONE CS_CTX, 14 elements, P = 2
        VCFG    CFG_A0, DESC0(2752, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(2, 3)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xdbb489
        VCFG    CFG_S0, DESC0(3025, 2, LINEAR, 1)
        li      a0, 14
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1644000f
        sw      t1, 0x20(t0)

# Operation 23: DESCR ONE CS_CTX, 281 elements, P = 0
        VCFG    CFG_A0, DESC0(1953, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(0, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x7dfa74
        VCFG    CFG_S0, DESC0(3081, 2, LINEAR, 2)
        li      a0, 281
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x363
        sw      t1, 0x2c(t0)

# Operation 24: CORR BCAST CS_CTXB, 174 elements, P = 128
        VCFG    CFG_A0, DESC0(1335, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(128, 4)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xd5541b
        VCFG    CFG_S0, DESC0(3643, 2, LINEAR, 4)
        li      a0, 174
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xae6824
        sw      t1, 0x10(t0)
        WAIT_RETIRED 25

# Operation 25: CORR TWO CS_CTXB, 155 elements, P = 1
        VCFG    CFG_A0, DESC0(3873, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x870283
        VCFG    CFG_B0, DESC0(4005, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 155
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x2c(t0)

# Operation 26: DESCR ONE CS_COMP, 284 elements, P = 4
        VCFG    CFG_A0, DESC0(3206, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xa524b7
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 284
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR

# Operation 27: CORR BCAST CS_COMP, 245 elements, P = 128
        VCFG    CFG_A0, DESC0(1183, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x9c577
        VCFG    CFG_S0, DESC0(284, 3, LINEAR, 1)
        li      a0, 245
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR

# Operation 28: DESCR ONE CS_COMP, 280 elements, P = 2
        VCFG    CFG_A0, DESC0(3800, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(2, 2)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x285550
        VCFG    CFG_S0, DESC0(348, 3, LINEAR, 1)
        li      a0, 280
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x155e59e
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xa
        sw      t1, 0x2c(t0)

# Operation 29: CORR ONE CS_CTX, 216 elements, P = 12
        VCFG    CFG_A0, DESC0(1647, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xb17bfd
        VCFG    CFG_S0, DESC0(628, 3, LINEAR, 4)
        li      a0, 216
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xf3c41c
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x14(t0)

# Operation 30: DESCR ONE CS_COMP, 243 elements, P = 4
        VCFG    CFG_A0, DESC0(2521, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(4, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x191d95
        VCFG    CFG_S0, DESC0(1204, 3, LINEAR, 1)
        li      a0, 243
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR

# Operation 31: DESCR ONE CS_CTXB, 31 elements, P = 12
        VCFG    CFG_A0, DESC0(2808, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x6b5aa6
        VCFG    CFG_S0, DESC0(1447, 3, LINEAR, 2)
        li      a0, 31
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR

# Operation 32: CORR BCAST CS_CTX, 110 elements, P = 64
        VCFG    CFG_A0, DESC0(531, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xea1431
        VCFG    CFG_S0, DESC0(1509, 3, LINEAR, 4)
        li      a0, 110
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR

# Operation 33: CORR ONE CS_CTX, 291 elements, P = 8
        VCFG    CFG_A0, DESC0(1662, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(8, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x9760ef
        VCFG    CFG_S0, DESC0(1669, 3, LINEAR, 1)
        li      a0, 291
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x8
        sw      t1, 0x2c(t0)
        li      t2, 16
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x644
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3
        sw      t1, 0x2c(t0)
        li      t2, 34
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 34: CORR ONE CS_COMP, 280 elements, P = 0
        VCFG    CFG_A0, DESC0(3527, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 3)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x83c216
        li      a0, 280
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 35

# Operation 35: CORR TWO CS_COMP, 254 elements, P = 1
        VCFG    CFG_A0, DESC0(1811, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x784ec
        VCFG    CFG_B0, DESC0(3920, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 4)
        li      a0, 254
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x8
        sw      t1, 0x2c(t0)
        li      t2, 10
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 36: CORR ONE CS_COMP, 287 elements, P = 1
        VCFG    CFG_A0, DESC0(3583, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x4f7f18
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 287
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x15d0
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x10(t0)

# Operation 37: CORR ONE CS_CTX, 176 elements, P = 16
        VCFG    CFG_A0, DESC0(2862, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(16, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xdcb649
        VCFG    CFG_S0, DESC0(2296, 2, LINEAR, 1)
        li      a0, 176
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x194c731
        sw      t1, 0xc(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xd3bed6a7
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xf
        sw      t1, 0x2c(t0)
        li      t2, 15
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1c6
        sw      t1, 0x2c(t0)

# Operation 38: CORR ONE CS_CTX, 283 elements, P = 4
        VCFG    CFG_A0, DESC0(3320, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 0)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x94fe3f
        VCFG    CFG_S0, DESC0(2384, 2, LINEAR, 1)
        li      a0, 283
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR

# Operation 39: CORR BCAST CS_CTXB, 220 elements, P = 64
        VCFG    CFG_A0, DESC0(1061, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 3)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xd840e
        VCFG    CFG_S0, DESC0(2944, 2, LINEAR, 4)
        li      a0, 220
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xfda3ff5f
        sw      t1, 0x2c(t0)
        li      t2, 23
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x2fe9f945
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1f63276
        sw      t1, 0x10(t0)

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
