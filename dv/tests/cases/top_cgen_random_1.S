# ============================================================================
# top_cgen_random_1.S  Random context codes, made by gen_top_cgen_random.py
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
        li      t1, 0xa
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xbc72
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x14d9d98
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xc25ced
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x193d38c
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x6b7f32
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x300e5d
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xf9c859
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xddc000e
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x137021c
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1864993
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x18
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1cd447e
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1e
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xa28623
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xfa97d
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xb6dcd
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xd073d
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x14c914f
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1153404
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x15fc0004
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x6ee61d
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1f02618
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x9
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xf836
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x158
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x763423
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x15a8be4
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x700411
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1859af1
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xeb5125
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1e78c95
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xd500094
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1acd705
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1d52151
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x11
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x3fc2ea
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x47b
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x17c7db8
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xaa5705
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1ca88db
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1716667
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1f24e1e
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x16c2153
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x103d0100
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1a8fa70
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1d203c6
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x11
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d8a0
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x32d9
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1b4e228
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11ad5e
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xf5e04f
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x7c4869
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x17cca43
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x198455e
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x154d00ce
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x58946d
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xbbf7a7
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x11
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x15fec89
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x0
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x153d810
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x104507a
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x3742c4
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x18e9007
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x53d043
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x10ab870
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xbdc01ae
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xfab91b
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1772d14
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x0
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x197dae
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x257380
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x5651fd
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1012569
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x743121
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1f6d2bf
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x64c64
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x18a8202
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xcf70066
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1070d14
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xb009f2
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1e
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x351
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1017627
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xc472f7
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1913b42
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1b6c209
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1a416ba
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1e8c766
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1c5b954
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x109401e0
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x18e0700
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x11f6a4c
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x2
        sw      t1, 0x30(t0)

# Operation 0: DESCR ONE CS_CTXB, 293 elements, P = 4
        VCFG    CFG_A0, DESC0(3972, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(4, 2)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x589890
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 4)
        li      a0, 293
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x25abb6
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x12093d26
        sw      t1, 0x2c(t0)
        li      t2, 2
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x3fe
        sw      t1, 0x2c(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 1: DESCR ONE CS_CTXB, 37 elements, P = 2
        VCFG    CFG_A0, DESC0(1377, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(2, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x746753
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 2)
        li      a0, 37
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x62f
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xe65
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x18(t0)

# Operation 2: DESCR ONE CS_CTX, 205 elements, P = 2
        VCFG    CFG_A0, DESC0(3650, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(2, 4)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x8b7199
        VCFG    CFG_S0, DESC0(74, 3, LINEAR, 1)
        li      a0, 205
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x7dbf924
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1e1915
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xbe6
        sw      t1, 0x2c(t0)
        li      t2, 37
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 3: CORR ONE CS_COMP, 21 elements, P = 4
        VCFG    CFG_A0, DESC0(1405, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(4, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x60c290
        VCFG    CFG_S0, DESC0(279, 3, LINEAR, 4)
        li      a0, 21
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xe585552f
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xc7b603
        sw      t1, 0x28(t0)
        li      t2, 32
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 4: DESCR ONE CS_COMP, 207 elements, P = 8
        VCFG    CFG_A0, DESC0(1645, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x56cef8
        VCFG    CFG_S0, DESC0(439, 3, LINEAR, 1)
        li      a0, 207
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1dd47ad
        sw      t1, 0x18(t0)

# Operation 5: CORR BCAST CS_COMP, 250 elements, P = 128
        VCFG    CFG_A0, DESC0(330, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 0)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x2b7113
        VCFG    CFG_S0, DESC0(646, 3, LINEAR, 1)
        li      a0, 250
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x99a
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x3a52cb
        sw      t1, 0x14(t0)
        li      t2, 39
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xc52f4fbe
        sw      t1, 0x2c(t0)
        li      t2, 3
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xd
        sw      t1, 0x2c(t0)
        li      t2, 8
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 6: CORR TWO CS_CTX, 294 elements, P = 4
        VCFG    CFG_A0, DESC0(2185, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(4, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x907f96
        VCFG    CFG_B0, DESC0(936, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(710, 3, LINEAR, 1)
        li      a0, 294
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x10(t0)
        li      t2, 1
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xb5e3c
        sw      t1, 0x0(t0)
        li      t2, 29
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 7: DESCR ONE CS_CTX, 83 elements, P = 1
        VCFG    CFG_A0, DESC0(2408, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(1, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xb62c22
        VCFG    CFG_S0, DESC0(1172, 2, LINEAR, 4)
        li      a0, 83
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xa2
        sw      t1, 0x2c(t0)
        li      t2, 19
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xcc0f6c
        sw      t1, 0x14(t0)
        li      t2, 21
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 8: CORR TWO CS_CTX, 130 elements, P = 4
        VCFG    CFG_A0, DESC0(2914, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(4, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x8aa672
        VCFG    CFG_B0, DESC0(1702, 1, LINEAR, -1)
        VCFG    CFG_S0, DESC0(1504, 2, LINEAR, 4)
        li      a0, 130
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x2dc7c7
        sw      t1, 0x10(t0)

# Operation 9: CORR BCAST CS_COMP, 175 elements, P = 64
        VCFG    CFG_A0, DESC0(336, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(64, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x51158d
        VCFG    CFG_S0, DESC0(1878, 3, LINEAR, 2)
        li      a0, 175
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x943863a5
        sw      t1, 0x2c(t0)

# Operation 10: DESCR ONE CS_CTX, 12 elements, P = 4
        VCFG    CFG_A0, DESC0(2195, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(4, 4)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xbaaad6
        VCFG    CFG_S0, DESC0(2102, 3, LINEAR, 1)
        li      a0, 12
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 11: CORR TWO CS_CTXB, 254 elements, P = 32
        VCFG    CFG_A0, DESC0(826, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(32, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x13bd48
        VCFG    CFG_B0, DESC0(1419, 1, LINEAR, -1)
        VCFG    CFG_S0, DESC0(2114, 3, LINEAR, 1)
        li      a0, 254
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x14(t0)

# Operation 12: CORR BCAST CS_CTXB, 66 elements, P = 64
        VCFG    CFG_A0, DESC0(2589, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x2d9b8e
        VCFG    CFG_S0, DESC0(2226, 3, LINEAR, 1)
        li      a0, 66
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x3f4ed95a
        sw      t1, 0x2c(t0)
        li      t2, 5
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x20(t0)
        li      t2, 29
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x2be
        sw      t1, 0x2c(t0)
        li      t2, 2
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 13: CORR TWO CS_COMP, 11 elements, P = 0
        VCFG    CFG_A0, DESC0(1132, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(0, 4)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x237475
        VCFG    CFG_B0, DESC0(2122, 1, LINEAR, 4)
        li      a0, 11
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x3
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1dce01c9
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xafd
        sw      t1, 0x2c(t0)

# Operation 14: DESCR ONE CS_CTXB, 174 elements, P = 8
        VCFG    CFG_A0, DESC0(394, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(8, 0)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x28d2e0
        VCFG    CFG_S0, DESC0(2226, 3, LINEAR, 1)
        li      a0, 174
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x167500be
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x32478
        sw      t1, 0x4(t0)

# Operation 15: DESCR ONE CS_CTXB, 113 elements, P = 0
        VCFG    CFG_A0, DESC0(2850, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(0, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x8b5230
        VCFG    CFG_S0, DESC0(2400, 3, LINEAR, 4)
        li      a0, 113
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x28(t0)
        li      t2, 6
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1f1421c
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xe05270
        sw      t1, 0x14(t0)
        li      t2, 32
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 16: CORR ONE CS_CTXB, 309 elements, P = 16
        VCFG    CFG_A0, DESC0(2274, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xbfe444
        VCFG    CFG_S0, DESC0(2852, 3, LINEAR, 2)
        li      a0, 309
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x13e036
        sw      t1, 0x0(t0)

# Operation 17: DESCR ONE CS_CTXB, 77 elements, P = 4
        VCFG    CFG_A0, DESC0(2055, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x8b9dd3
        VCFG    CFG_S0, DESC0(3156, 3, LINEAR, 2)
        li      a0, 77
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x30(t0)
        li      t2, 25
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xe
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x70b54c
        sw      t1, 0x0(t0)

# Operation 18: CORR ONE CS_COMP, 193 elements, P = 8
        VCFG    CFG_A0, DESC0(2651, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(8, 0)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x713b83
        VCFG    CFG_S0, DESC0(3310, 3, LINEAR, 2)
        li      a0, 193
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x190f0d1
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x61e
        sw      t1, 0x2c(t0)
        li      t2, 1
1:      addi    t2, t2, -1
        bnez    t2, 1b
        WAIT_RETIRED 19

# Operation 19: CORR BCAST CS_COMP, 263 elements, P = 64
        VCFG    CFG_A0, DESC0(2501, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(64, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x9eba87
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 4)
        li      a0, 263
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xda0b90
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x24(t0)

# Operation 20: CORR BCAST CS_CTX, 254 elements, P = 128
        VCFG    CFG_A0, DESC0(170, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xa23c4b
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 2)
        li      a0, 254
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x30(t0)

# Operation 21: CORR BCAST CS_CTXB, 79 elements, P = 72
        VCFG    CFG_A0, DESC0(3969, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x82a4c1
        VCFG    CFG_S0, DESC0(128, 3, LINEAR, 2)
        li      a0, 79
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x18(t0)
        li      t2, 5
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xb5d28dee
        sw      t1, 0x2c(t0)

# Operation 22: CORR TWO CS_COMP, 143 elements, P = 8
        VCFG    CFG_A0, DESC0(1943, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x118cc4
        VCFG    CFG_B0, DESC0(613, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(144, 3, LINEAR, 1)
        li      a0, 143
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xbc2e9ff5
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x3
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x24(t0)

# Operation 23: DESCR ONE CS_COMP, 127 elements, P = 0
        VCFG    CFG_A0, DESC0(2593, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(0, 3)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xc910c2
        VCFG    CFG_S0, DESC0(416, 3, LINEAR, 4)
        li      a0, 127
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1bdfaac
        sw      t1, 0x8(t0)

# Operation 24: CORR BCAST CS_CTX, 312 elements, P = 72
        VCFG    CFG_A0, DESC0(1135, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x5c7061
        VCFG    CFG_S0, DESC0(800, 2, LINEAR, 1)
        li      a0, 312
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xb
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x524
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x0(t0)
        li      t2, 39
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 25: DESCR ONE CS_CTX, 19 elements, P = 32
        VCFG    CFG_A0, DESC0(2805, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(32, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x9cfd71
        VCFG    CFG_S0, DESC0(924, 3, LINEAR, 4)
        li      a0, 19
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 26: DESCR ONE CS_CTX, 255 elements, P = 32
        VCFG    CFG_A0, DESC0(1898, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x766b5e
        VCFG    CFG_S0, DESC0(1000, 3, LINEAR, 1)
        li      a0, 255
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x14(t0)

# Operation 27: DESCR ONE CS_CTX, 42 elements, P = 0
        VCFG    CFG_A0, DESC0(3935, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 2)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xd910dd
        VCFG    CFG_S0, DESC0(1016, 2, LINEAR, 1)
        li      a0, 42
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x26fb5e56
        sw      t1, 0x2c(t0)

# Operation 28: DESCR ONE CS_CTXB, 76 elements, P = 0
        VCFG    CFG_A0, DESC0(2082, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(0, 1)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x767fe9
        VCFG    CFG_S0, DESC0(1058, 2, LINEAR, 4)
        li      a0, 76
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR

# Operation 29: DESCR ONE CS_CTX, 270 elements, P = 2
        VCFG    CFG_A0, DESC0(962, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(2, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x30ab1c
        VCFG    CFG_S0, DESC0(1255, 3, LINEAR, 2)
        li      a0, 270
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xa8dc32
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x7da875
        sw      t1, 0xc(t0)
        li      t2, 38
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 30: DESCR ONE CS_CTXB, 311 elements, P = 0
        VCFG    CFG_A0, DESC0(1633, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 4)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xeb7fec
        VCFG    CFG_S0, DESC0(1362, 2, LINEAR, 4)
        li      a0, 311
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x2
        sw      t1, 0x2c(t0)
        li      t2, 14
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x0(t0)

# Operation 31: CORR BCAST CS_CTXB, 258 elements, P = 72
        VCFG    CFG_A0, DESC0(328, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x717f5e
        VCFG    CFG_S0, DESC0(1795, 3, LINEAR, 2)
        li      a0, 258
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x451e07ea
        sw      t1, 0x2c(t0)
        li      t2, 21
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xee
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x10(t0)

# Operation 32: CORR BCAST CS_CTXB, 50 elements, P = 72
        VCFG    CFG_A0, DESC0(1682, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(72, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x8262cd
        VCFG    CFG_S0, DESC0(2131, 3, LINEAR, 1)
        li      a0, 50
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xd08ef562
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xd1300a6
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x889f5e9a
        sw      t1, 0x2c(t0)

# Operation 33: CORR TWO CS_CTXB, 168 elements, P = 0
        VCFG    CFG_A0, DESC0(1218, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(0, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xc8e289
        VCFG    CFG_B0, DESC0(2683, 1, LINEAR, 3)
        li      a0, 168
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1daf0a5
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x7dff04ae
        sw      t1, 0x2c(t0)

# Operation 34: CORR ONE CS_COMP, 295 elements, P = 12
        VCFG    CFG_A0, DESC0(3297, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 2)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x9927a8
        VCFG    CFG_S0, DESC0(2131, 3, LINEAR, 2)
        li      a0, 295
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xafe
        sw      t1, 0x2c(t0)
        li      t2, 9
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xf06
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xa
        sw      t1, 0x2c(t0)

# Operation 35: CORR ONE CS_CTX, 90 elements, P = 16
        VCFG    CFG_A0, DESC0(3986, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xe42b06
        VCFG    CFG_S0, DESC0(2515, 3, LINEAR, 2)
        li      a0, 90
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x198a886
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x30(t0)

# Operation 36: CORR ONE CS_CTXB, 317 elements, P = 16
        VCFG    CFG_A0, DESC0(3755, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 0)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xf5e4c4
        VCFG    CFG_S0, DESC0(2595, 3, LINEAR, 2)
        li      a0, 317
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR

# Operation 37: CORR TWO CS_COMP, 163 elements, P = 8
        VCFG    CFG_A0, DESC0(3344, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(8, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x73d87f
        VCFG    CFG_B0, DESC0(2473, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(2606, 2, LINEAR, 4)
        li      a0, 163
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x815018b
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x24(t0)
        li      t2, 27
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xe5346059
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x4(t0)

# Operation 38: CORR TWO CS_CTXB, 192 elements, P = 32
        VCFG    CFG_A0, DESC0(3182, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(32, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x7bd558
        VCFG    CFG_B0, DESC0(2904, 1, LINEAR, -1)
        VCFG    CFG_S0, DESC0(2899, 3, LINEAR, 2)
        li      a0, 192
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xd
        sw      t1, 0x2c(t0)
        li      t2, 9
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x18(t0)
        li      t2, 33
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x2c(t0)
        li      t2, 22
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 39: CORR TWO CS_CTX, 253 elements, P = 16
        VCFG    CFG_A0, DESC0(748, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(16, 0)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x34c590
        VCFG    CFG_B0, DESC0(1225, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(3091, 3, LINEAR, 4)
        li      a0, 253
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR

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
