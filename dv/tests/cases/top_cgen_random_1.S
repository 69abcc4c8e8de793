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
        VCFG    CFG_A0, DESC0(3386, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(4, 3)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x6a17b9
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 293
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR

# Operation 1: CORR BCAST CS_COMP, 171 elements, P = 72
        VCFG    CFG_A0, DESC0(229, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x8cfe5c
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 171
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR

# Operation 2: CORR TWO CS_CTX, 38 elements, P = 1
        VCFG    CFG_A0, DESC0(136, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(1, 3)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xc10faa
        VCFG    CFG_B0, DESC0(2303, 1, LINEAR, -1)
        VCFG    CFG_S0, DESC0(88, 3, LINEAR, 1)
        li      a0, 38
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x870
        sw      t1, 0x2c(t0)

# Operation 3: CORR BCAST CS_COMP, 152 elements, P = 72
        VCFG    CFG_A0, DESC0(2637, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(72, 3)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x1d3b99
        VCFG    CFG_S0, DESC0(293, 2, LINEAR, 1)
        li      a0, 152
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x4
        sw      t1, 0x2c(t0)
        li      t2, 33
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x18(t0)

# Operation 4: DESCR ONE CS_CTX, 205 elements, P = 2
        VCFG    CFG_A0, DESC0(1312, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(2, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x8b7199
        VCFG    CFG_S0, DESC0(365, 2, LINEAR, 1)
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

# Operation 5: CORR ONE CS_COMP, 21 elements, P = 4
        VCFG    CFG_A0, DESC0(3775, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(4, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x60c290
        VCFG    CFG_S0, DESC0(570, 2, LINEAR, 1)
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

# Operation 6: DESCR ONE CS_COMP, 207 elements, P = 8
        VCFG    CFG_A0, DESC0(1285, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xcfa6cf
        VCFG    CFG_S0, DESC0(610, 2, LINEAR, 1)
        li      a0, 207
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x18ae013e
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x28(t0)

# Operation 7: CORR BCAST CS_CTX, 35 elements, P = 128
        VCFG    CFG_A0, DESC0(693, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 1)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x2aa330
        VCFG    CFG_S0, DESC0(696, 3, LINEAR, 1)
        li      a0, 35
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xbc78a6
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xc78fec45
        sw      t1, 0x2c(t0)

# Operation 8: CORR ONE CS_COMP, 284 elements, P = 1
        VCFG    CFG_A0, DESC0(320, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x6156c4
        VCFG    CFG_S0, DESC0(696, 3, LINEAR, 1)
        li      a0, 284
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xc82ad589
        sw      t1, 0x2c(t0)

# Operation 9: DESCR ONE CS_COMP, 116 elements, P = 1
        VCFG    CFG_A0, DESC0(2989, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x75305d
        VCFG    CFG_S0, DESC0(817, 2, LINEAR, 1)
        li      a0, 116
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR

# Operation 10: CORR TWO CS_CTX, 316 elements, P = 0
        VCFG    CFG_A0, DESC0(3387, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x301ba9
        VCFG    CFG_B0, DESC0(1963, 1, LINEAR, 1)
        li      a0, 316
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x7b9b70
        sw      t1, 0x28(t0)
        li      t2, 7
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 11: CORR TWO CS_COMP, 152 elements, P = 8
        VCFG    CFG_A0, DESC0(3907, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(8, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x35263b
        VCFG    CFG_B0, DESC0(2600, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(933, 2, LINEAR, 1)
        li      a0, 152
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR

# Operation 12: DESCR ONE CS_CTXB, 307 elements, P = 12
        VCFG    CFG_A0, DESC0(3205, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(12, 2)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x101e75
        VCFG    CFG_S0, DESC0(1237, 2, LINEAR, 1)
        li      a0, 307
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xc
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x5dcf5f
        sw      t1, 0x10(t0)

# Operation 13: CORR ONE CS_CTXB, 43 elements, P = 8
        VCFG    CFG_A0, DESC0(3669, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 0)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xf0d3fa
        VCFG    CFG_S0, DESC0(1544, 2, LINEAR, 1)
        li      a0, 43
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x5
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x8
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xc
        sw      t1, 0x2c(t0)
        li      t2, 5
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 14: CORR ONE CS_COMP, 40 elements, P = 0
        VCFG    CFG_A0, DESC0(81, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(0, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x7e465b
        li      a0, 40
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x277a91
        sw      t1, 0x14(t0)

# Operation 15: CORR ONE CS_CTX, 74 elements, P = 12
        VCFG    CFG_A0, DESC0(875, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x20552f
        VCFG    CFG_S0, DESC0(1584, 2, LINEAR, 1)
        li      a0, 74
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x24(t0)

# Operation 16: CORR BCAST CS_COMP, 107 elements, P = 64
        VCFG    CFG_A0, DESC0(3544, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xc6e59
        VCFG    CFG_S0, DESC0(1632, 2, LINEAR, 1)
        li      a0, 107
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x19dd349
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xca000e8
        sw      t1, 0x20(t0)

# Operation 17: DESCR ONE CS_CTXB, 14 elements, P = 16
        VCFG    CFG_A0, DESC0(154, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(16, 0)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x947f81
        VCFG    CFG_S0, DESC0(1672, 2, LINEAR, 1)
        li      a0, 14
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x65d
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xf8d48f
        sw      t1, 0xc(t0)
        li      t2, 34
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1d74353
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xafd
        sw      t1, 0x2c(t0)

# Operation 18: DESCR ONE CS_CTXB, 174 elements, P = 8
        VCFG    CFG_A0, DESC0(1797, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(8, 0)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xc360b3
        VCFG    CFG_S0, DESC0(1686, 2, LINEAR, 1)
        li      a0, 174
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x4cb05ec1
        sw      t1, 0x2c(t0)

# Operation 19: CORR BCAST CS_COMP, 239 elements, P = 128
        VCFG    CFG_A0, DESC0(1009, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 4)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x2d206a
        VCFG    CFG_S0, DESC0(1860, 2, LINEAR, 1)
        li      a0, 239
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xb8378d82
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x16f2eb6
        sw      t1, 0x18(t0)

# Operation 20: CORR ONE CS_COMP, 22 elements, P = 1
        VCFG    CFG_A0, DESC0(2090, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(1, 0)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xbca5f8
        VCFG    CFG_S0, DESC0(1924, 2, LINEAR, 1)
        li      a0, 22
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1f1421c
        sw      t1, 0xc(t0)

# Operation 21: CORR TWO CS_CTXB, 86 elements, P = 12
        VCFG    CFG_A0, DESC0(1034, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xf59cd1
        VCFG    CFG_B0, DESC0(1736, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(2100, 2, LINEAR, 1)
        li      a0, 86
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x28(t0)
        li      t2, 16
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x13e036
        sw      t1, 0x0(t0)

# Operation 22: DESCR ONE CS_CTXB, 77 elements, P = 4
        VCFG    CFG_A0, DESC0(2548, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xd51536
        VCFG    CFG_S0, DESC0(2212, 2, LINEAR, 1)
        li      a0, 77
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xf080c
        sw      t1, 0x4(t0)

# Operation 23: CORR ONE CS_CTX, 62 elements, P = 0
        VCFG    CFG_A0, DESC0(2428, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(0, 1)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x801858
        li      a0, 62
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xb6b0f2
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xb7c
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x190f0d1
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x61e
        sw      t1, 0x2c(t0)
        li      t2, 1
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 24: CORR BCAST CS_COMP, 263 elements, P = 64
        VCFG    CFG_A0, DESC0(3350, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(64, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x730b19
        VCFG    CFG_S0, DESC0(2289, 2, LINEAR, 1)
        li      a0, 263
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xda0b90
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x24(t0)

# Operation 25: CORR BCAST CS_CTX, 254 elements, P = 128
        VCFG    CFG_A0, DESC0(2382, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 0)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xb8a617
        VCFG    CFG_S0, DESC0(2489, 2, LINEAR, 1)
        li      a0, 254
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x30(t0)
        li      t2, 39
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xcc5
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x7c0
        sw      t1, 0x2c(t0)
        li      t2, 33
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 26: DESCR ONE CS_COMP, 52 elements, P = 16
        VCFG    CFG_A0, DESC0(2909, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 0)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x50dc5
        VCFG    CFG_S0, DESC0(2553, 2, LINEAR, 1)
        li      a0, 52
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1459e2f
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x3
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xd4a74958
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x5610179
        sw      t1, 0x20(t0)
        li      t2, 36
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 27: CORR BCAST CS_COMP, 120 elements, P = 72
        VCFG    CFG_A0, DESC0(3274, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xca2e36
        VCFG    CFG_S0, DESC0(2605, 2, LINEAR, 1)
        li      a0, 120
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xeee
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xbb798e9b
        sw      t1, 0x2c(t0)
        li      t2, 38
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 28: CORR BCAST CS_CTX, 312 elements, P = 72
        VCFG    CFG_A0, DESC0(1331, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xe4d4ad
        VCFG    CFG_S0, DESC0(2653, 2, LINEAR, 1)
        li      a0, 312
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0xc(t0)
        li      t2, 14
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x6
        sw      t1, 0x2c(t0)

# Operation 29: CORR ONE CS_CTX, 30 elements, P = 0
        VCFG    CFG_A0, DESC0(1774, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(0, 0)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xb43456
        li      a0, 30
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x2c354a1b
        sw      t1, 0x2c(t0)
        li      t2, 26
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1805047
        sw      t1, 0x18(t0)
        li      t2, 15
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 30: DESCR ONE CS_CTXB, 238 elements, P = 16
        VCFG    CFG_A0, DESC0(3700, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x7f0fad
        VCFG    CFG_S0, DESC0(2869, 2, LINEAR, 1)
        li      a0, 238
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xd
        sw      t1, 0x2c(t0)

# Operation 31: CORR BCAST CS_CTXB, 102 elements, P = 72
        VCFG    CFG_A0, DESC0(1247, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x63243e
        VCFG    CFG_S0, DESC0(2968, 3, LINEAR, 1)
        li      a0, 102
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x428c96
        sw      t1, 0x10(t0)
        li      t2, 20
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x8
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x30(t0)
        li      t2, 6
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x215c1c0b
        sw      t1, 0x2c(t0)

# Operation 32: CORR ONE CS_COMP, 231 elements, P = 16
        VCFG    CFG_A0, DESC0(2195, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x3ed43a
        VCFG    CFG_S0, DESC0(2992, 3, LINEAR, 1)
        li      a0, 231
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xb2b3d222
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x2c(t0)

# Operation 33: CORR ONE CS_CTXB, 92 elements, P = 1
        VCFG    CFG_A0, DESC0(480, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xda2770
        VCFG    CFG_S0, DESC0(3104, 3, LINEAR, 1)
        li      a0, 92
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR

# Operation 34: CORR BCAST CS_CTXB, 258 elements, P = 72
        VCFG    CFG_A0, DESC0(2561, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x880e18
        VCFG    CFG_S0, DESC0(3107, 2, LINEAR, 1)
        li      a0, 258
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x451e07ea
        sw      t1, 0x2c(t0)
        li      t2, 21
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xee
        sw      t1, 0x2c(t0)
        WAIT_RETIRED 35

# Operation 35: CORR ONE CS_CTXB, 196 elements, P = 1
        VCFG    CFG_A0, DESC0(2488, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(1, 0)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xd76519
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 196
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x826
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xd08ef562
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xd1300a6
        sw      t1, 0x20(t0)

# Operation 36: CORR ONE CS_CTXB, 275 elements, P = 12
        VCFG    CFG_A0, DESC0(2443, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(12, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x45cda9
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 275
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xa25c57
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x24(t0)
        li      t2, 18
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1daf0a5
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x4(t0)

# Operation 37: CORR ONE CS_CTX, 270 elements, P = 32
        VCFG    CFG_A0, DESC0(2063, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x5c905c
        VCFG    CFG_S0, DESC0(176, 3, LINEAR, 1)
        li      a0, 270
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1107322
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x389c1ccf
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xf06
        sw      t1, 0x2c(t0)

# Operation 38: DESCR ONE CS_CTX, 281 elements, P = 8
        VCFG    CFG_A0, DESC0(876, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(8, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x11180c
        VCFG    CFG_S0, DESC0(240, 3, LINEAR, 1)
        li      a0, 281
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 39: CORR ONE CS_COMP, 90 elements, P = 16
        VCFG    CFG_A0, DESC0(3015, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x384da6
        VCFG    CFG_S0, DESC0(521, 3, LINEAR, 1)
        li      a0, 90
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x198a886
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x30(t0)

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
