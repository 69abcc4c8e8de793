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
        VCFG    CFG_A0, DESC0(1724, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 0)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xe5e138
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 71
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR

# Operation 1: CORR ONE CS_CTX, 14 elements, P = 1
        VCFG    CFG_A0, DESC0(552, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xbabb7f
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 14
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xb
        sw      t1, 0x2c(t0)
        li      t2, 1
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x4d86ef
        sw      t1, 0xc(t0)

# Operation 2: DESCR ONE CS_COMP, 59 elements, P = 8
        VCFG    CFG_A0, DESC0(4003, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 0)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x72daf0
        VCFG    CFG_S0, DESC0(71, 2, LINEAR, 1)
        li      a0, 59
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x2c(t0)
        li      t2, 15
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1ad42f3
        sw      t1, 0x14(t0)
        li      t2, 29
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 3: CORR ONE CS_COMP, 301 elements, P = 16
        VCFG    CFG_A0, DESC0(2686, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(16, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x425424
        VCFG    CFG_S0, DESC0(112, 3, LINEAR, 1)
        li      a0, 301
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x11
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x2
        sw      t1, 0x2c(t0)
        li      t2, 15
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3a6b86a7
        sw      t1, 0x2c(t0)

# Operation 4: CORR BCAST CS_CTXB, 133 elements, P = 128
        VCFG    CFG_A0, DESC0(2283, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(128, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x26af80
        VCFG    CFG_S0, DESC0(130, 2, LINEAR, 1)
        li      a0, 133
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xb948f82a
        sw      t1, 0x2c(t0)
        li      t2, 7
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1
        sw      t1, 0x2c(t0)
        li      t2, 34
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x6cc0148
        sw      t1, 0x20(t0)

# Operation 5: CORR ONE CS_COMP, 224 elements, P = 16
        VCFG    CFG_A0, DESC0(174, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(16, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xe1a5db
        VCFG    CFG_S0, DESC0(130, 2, LINEAR, 1)
        li      a0, 224
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x9
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x69897f7f
        sw      t1, 0x2c(t0)
        li      t2, 20
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x28(t0)

# Operation 6: CORR ONE CS_CTXB, 250 elements, P = 32
        VCFG    CFG_A0, DESC0(604, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(32, 0)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x62e2b
        VCFG    CFG_S0, DESC0(242, 2, LINEAR, 1)
        li      a0, 250
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x313
        sw      t1, 0x2c(t0)
        li      t2, 24
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x8(t0)

# Operation 7: CORR ONE CS_CTXB, 64 elements, P = 1
        VCFG    CFG_A0, DESC0(2740, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 3)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xb151ad
        VCFG    CFG_S0, DESC0(256, 3, LINEAR, 1)
        li      a0, 64
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR

# Operation 8: CORR TWO CS_CTX, 256 elements, P = 8
        VCFG    CFG_A0, DESC0(3744, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x44d96a
        VCFG    CFG_B0, DESC0(3966, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(298, 2, LINEAR, 1)
        li      a0, 256
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x118dd00
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x312001
        sw      t1, 0x24(t0)
        li      t2, 12
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 9: CORR ONE CS_CTXB, 36 elements, P = 1
        VCFG    CFG_A0, DESC0(307, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x63fdf8
        VCFG    CFG_S0, DESC0(768, 3, LINEAR, 1)
        li      a0, 36
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1cb
        sw      t1, 0x2c(t0)
        li      t2, 28
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xb
        sw      t1, 0x2c(t0)

# Operation 10: DESCR ONE CS_CTX, 238 elements, P = 4
        VCFG    CFG_A0, DESC0(2937, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(4, 4)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x7776fa
        VCFG    CFG_S0, DESC0(810, 2, LINEAR, 1)
        li      a0, 238
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 11: CORR TWO CS_COMP, 94 elements, P = 16
        VCFG    CFG_A0, DESC0(438, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x67a87d
        VCFG    CFG_B0, DESC0(2078, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(1048, 2, LINEAR, 1)
        li      a0, 94
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x2c(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xc3de54
        sw      t1, 0x28(t0)

# Operation 12: CORR ONE CS_CTXB, 239 elements, P = 32
        VCFG    CFG_A0, DESC0(1453, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(32, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x6725e0
        VCFG    CFG_S0, DESC0(1056, 3, LINEAR, 1)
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

# Operation 13: DESCR ONE CS_CTX, 250 elements, P = 1
        VCFG    CFG_A0, DESC0(3973, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x445686
        VCFG    CFG_S0, DESC0(1112, 3, LINEAR, 1)
        li      a0, 250
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 14: CORR BCAST CS_CTXB, 90 elements, P = 72
        VCFG    CFG_A0, DESC0(1104, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x7fde17
        VCFG    CFG_S0, DESC0(1128, 2, LINEAR, 1)
        li      a0, 90
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x8eb
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x120c01b3
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xf7b2de
        sw      t1, 0x8(t0)

# Operation 15: CORR TWO CS_CTX, 134 elements, P = 12
        VCFG    CFG_A0, DESC0(2733, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 2)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x84a133
        VCFG    CFG_B0, DESC0(761, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1144, 2, LINEAR, 1)
        li      a0, 134
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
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
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x4(t0)

# Operation 16: CORR TWO CS_CTX, 165 elements, P = 12
        VCFG    CFG_A0, DESC0(2741, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x2a9f8f
        VCFG    CFG_B0, DESC0(4076, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(1320, 2, LINEAR, 1)
        li      a0, 165
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x14(t0)
        li      t2, 16
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 17: CORR BCAST CS_CTXB, 96 elements, P = 72
        VCFG    CFG_A0, DESC0(1109, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xcefc3d
        VCFG    CFG_S0, DESC0(1362, 3, LINEAR, 1)
        li      a0, 96
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xed097b21
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x157607a
        sw      t1, 0x28(t0)
        li      t2, 20
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 18: CORR ONE CS_CTXB, 183 elements, P = 32
        VCFG    CFG_A0, DESC0(718, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xf5ee6f
        VCFG    CFG_S0, DESC0(1386, 3, LINEAR, 1)
        li      a0, 183
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x5
        sw      t1, 0x2c(t0)
        li      t2, 28
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 19: DESCR ONE CS_CTXB, 123 elements, P = 16
        VCFG    CFG_A0, DESC0(2331, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x5c1d43
        VCFG    CFG_S0, DESC0(1426, 3, LINEAR, 1)
        li      a0, 123
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xc
        sw      t1, 0x2c(t0)
        li      t2, 17
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 20: DESCR ONE CS_CTXB, 130 elements, P = 1
        VCFG    CFG_A0, DESC0(1536, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xba609a
        VCFG    CFG_S0, DESC0(1528, 2, LINEAR, 1)
        li      a0, 130
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1f959d
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x18(t0)
        WAIT_RETIRED 21

# Operation 21: CORR TWO CS_COMP, 297 elements, P = 1
        VCFG    CFG_A0, DESC0(3232, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x646df4
        VCFG    CFG_B0, DESC0(3881, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 297
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x131f03f
        sw      t1, 0x24(t0)
        li      t2, 33
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x17a1ef
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x8(t0)
        li      t2, 33
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 22: CORR ONE CS_CTXB, 158 elements, P = 32
        VCFG    CFG_A0, DESC0(72, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(32, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xab2f91
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 158
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xab7
        sw      t1, 0x2c(t0)

# Operation 23: CORR BCAST CS_CTXB, 27 elements, P = 72
        VCFG    CFG_A0, DESC0(529, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x8f0b53
        VCFG    CFG_S0, DESC0(32, 2, LINEAR, 1)
        li      a0, 27
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xeb27a2ab
        sw      t1, 0x2c(t0)
        li      t2, 34
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 24: CORR BCAST CS_CTX, 73 elements, P = 72
        VCFG    CFG_A0, DESC0(12, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x3f27bc
        VCFG    CFG_S0, DESC0(32, 2, LINEAR, 1)
        li      a0, 73
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x24(t0)
        li      t2, 25
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1cef150
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x141176a
        sw      t1, 0x8(t0)

# Operation 25: DESCR ONE CS_CTX, 154 elements, P = 12
        VCFG    CFG_A0, DESC0(1177, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x65ed8a
        VCFG    CFG_S0, DESC0(32, 2, LINEAR, 1)
        li      a0, 154
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x8b744c
        sw      t1, 0x1c(t0)
        li      t2, 32
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x233aac1a
        sw      t1, 0x2c(t0)

# Operation 26: CORR ONE CS_COMP, 284 elements, P = 4
        VCFG    CFG_A0, DESC0(1592, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 3)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xa524b7
        VCFG    CFG_S0, DESC0(186, 2, LINEAR, 1)
        li      a0, 284
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR

# Operation 27: CORR BCAST CS_COMP, 245 elements, P = 128
        VCFG    CFG_A0, DESC0(1839, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x9c577
        VCFG    CFG_S0, DESC0(754, 2, LINEAR, 1)
        li      a0, 245
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR

# Operation 28: DESCR ONE CS_COMP, 280 elements, P = 2
        VCFG    CFG_A0, DESC0(755, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(2, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xf680a5
        VCFG    CFG_S0, DESC0(818, 2, LINEAR, 1)
        li      a0, 280
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x10(t0)

# Operation 29: CORR ONE CS_CTXB, 214 elements, P = 0
        VCFG    CFG_A0, DESC0(2436, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(0, 0)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xf1bc6a
        li      a0, 214
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xba5730a7
        sw      t1, 0x2c(t0)

# Operation 30: CORR ONE CS_CTXB, 67 elements, P = 2
        VCFG    CFG_A0, DESC0(3667, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(2, 3)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x620312
        VCFG    CFG_S0, DESC0(1098, 2, LINEAR, 1)
        li      a0, 67
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xf3c41c
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1b86939
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1bd0218
        sw      t1, 0x10(t0)
        li      t2, 20
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 31: DESCR ONE CS_CTX, 103 elements, P = 12
        VCFG    CFG_A0, DESC0(2612, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xcada1f
        VCFG    CFG_S0, DESC0(1362, 2, LINEAR, 1)
        li      a0, 103
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x0
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xc56c793f
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1d42862
        sw      t1, 0x1c(t0)
        li      t2, 6
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 32: CORR ONE CS_CTX, 291 elements, P = 8
        VCFG    CFG_A0, DESC0(1860, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(8, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x9760ef
        VCFG    CFG_S0, DESC0(1465, 2, LINEAR, 1)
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

# Operation 33: CORR ONE CS_COMP, 280 elements, P = 0
        VCFG    CFG_A0, DESC0(3172, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x3b3e16
        li      a0, 280
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        WAIT_RETIRED 34

# Operation 34: CORR TWO CS_COMP, 254 elements, P = 1
        VCFG    CFG_A0, DESC0(3769, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x656ee
        VCFG    CFG_B0, DESC0(240, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 254
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR

# Operation 35: DESCR ONE CS_CTX, 107 elements, P = 12
        VCFG    CFG_A0, DESC0(397, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xa5780f
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 107
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 36: CORR BCAST CS_CTX, 71 elements, P = 72
        VCFG    CFG_A0, DESC0(1148, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x82efb5
        VCFG    CFG_S0, DESC0(107, 3, LINEAR, 1)
        li      a0, 71
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x15d0
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x10(t0)

# Operation 37: CORR ONE CS_CTX, 176 elements, P = 16
        VCFG    CFG_A0, DESC0(67, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xdcb649
        VCFG    CFG_S0, DESC0(107, 3, LINEAR, 1)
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
        VCFG    CFG_A0, DESC0(51, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x800d19
        VCFG    CFG_S0, DESC0(195, 3, LINEAR, 1)
        li      a0, 283
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xff0ce647
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x4f40f7
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1e45cde
        sw      t1, 0x1c(t0)

# Operation 39: CORR BCAST CS_CTXB, 85 elements, P = 72
        VCFG    CFG_A0, DESC0(1047, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(72, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x5e57a
        VCFG    CFG_S0, DESC0(755, 3, LINEAR, 1)
        li      a0, 85
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x142aa49
        sw      t1, 0x24(t0)
        li      t2, 29
1:      addi    t2, t2, -1
        bnez    t2, 1b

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
