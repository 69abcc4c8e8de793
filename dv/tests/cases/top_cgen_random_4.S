# ============================================================================
# top_cgen_random_4.S  Random context codes, made by gen_top_cgen_random.py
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
        li      t1, 0x1b
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x22
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x220e44
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xa257a
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xcd9d56
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1194b32
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d5fe34
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x94290e
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x7110199
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x10a69e8
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x112c7b8
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0xb
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x14
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x3
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1480857
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x19d0189
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x854008
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x199d44c
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x8b2285
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x6309fe
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x9490054
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x14102f2
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1bc1195
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x17
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1163
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xd5f
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xc69f00
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1030c5f
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x7f6c5a
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x5b0750
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x7ea104
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xf27a1c
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1e32008f
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1de825d
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1a2c18b
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1b
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x3
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xf0efc5
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x9f9f4b
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1b232d5
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x187c951
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x1044962
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x63e772
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xd3f0bc
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xdc900d8
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xe71a48
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x52989d
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x3
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x4
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x0
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x140b10b
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1feb4a5
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x8f94f1
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x109a99a
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x111b9f2
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x14bc667
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x4aa00f1
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1fe9b56
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x158f989
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x2
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x343eca
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x56
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xdf3179
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x17e6f45
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x12d7316
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xa42eb6
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x144d44b
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x11df782
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x33a0065
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1adc94a
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1f8b60
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x12
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1dcb28
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xf7a
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x5ae67b
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x94f406
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xeb0481
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xd256a
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x15eb59
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xb6d3b8
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1ca20165
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1edcfa0
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1e8d35d
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x9
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x2
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x38
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x14dc8cc
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xd22393
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1b905e4
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1e2f950
        sw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x1bd2ff5
        sw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x13db38c
        sw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x962015c
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x13c470f
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x62012c
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x18
        sw      t1, 0x30(t0)

# Operation 0: DESCR ONE CS_CTXB, 308 elements, P = 2
        VCFG    CFG_A0, DESC0(76, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(2, 2)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x746ccf
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 308
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x24(t0)
        li      t2, 14
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x4(t0)
        li      t2, 4
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 1: CORR BCAST CS_COMP, 78 elements, P = 128
        VCFG    CFG_A0, DESC0(4019, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x52496e
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 78
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR

# Operation 2: CORR TWO CS_CTXB, 104 elements, P = 32
        VCFG    CFG_A0, DESC0(1981, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(32, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x7defb1
        VCFG    CFG_B0, DESC0(302, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 104
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xd4b
        sw      t1, 0x2c(t0)
        li      t2, 13
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x3e0
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x488d22
        sw      t1, 0x10(t0)

# Operation 3: CORR TWO CS_COMP, 61 elements, P = 16
        VCFG    CFG_A0, DESC0(331, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x17c8db
        VCFG    CFG_B0, DESC0(3523, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(48, 3, LINEAR, 1)
        li      a0, 61
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x78a277a8
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x20(t0)
        li      t2, 18
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x1c(t0)
        li      t2, 18
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x20ac8ad8
        sw      t1, 0x2c(t0)

# Operation 4: CORR ONE CS_CTX, 239 elements, P = 32
        VCFG    CFG_A0, DESC0(3307, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(32, 3)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xcc4a98
        VCFG    CFG_S0, DESC0(96, 3, LINEAR, 1)
        li      a0, 239
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1da
        sw      t1, 0x2c(t0)

# Operation 5: CORR TWO CS_CTX, 283 elements, P = 0
        VCFG    CFG_A0, DESC0(1326, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xd18493
        VCFG    CFG_B0, DESC0(3862, 1, LINEAR, 1)
        li      a0, 283
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR

# Operation 6: DESCR ONE CS_COMP, 306 elements, P = 1
        VCFG    CFG_A0, DESC0(2104, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(1, 4)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xa97a2
        VCFG    CFG_S0, DESC0(152, 3, LINEAR, 1)
        li      a0, 306
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR

# Operation 7: CORR BCAST CS_CTX, 154 elements, P = 72
        VCFG    CFG_A0, DESC0(612, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(72, 0)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x619392
        VCFG    CFG_S0, DESC0(308, 2, LINEAR, 1)
        li      a0, 154
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xdb0
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xcc60e673
        sw      t1, 0x2c(t0)

# Operation 8: CORR TWO CS_CTXB, 229 elements, P = 1
        VCFG    CFG_A0, DESC0(1604, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x6c26a1
        VCFG    CFG_B0, DESC0(968, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(380, 2, LINEAR, 1)
        li      a0, 229
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x5
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xb
        sw      t1, 0x2c(t0)
        li      t2, 20
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 9: DESCR ONE CS_CTX, 251 elements, P = 32
        VCFG    CFG_A0, DESC0(620, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x6942e3
        VCFG    CFG_S0, DESC0(458, 3, LINEAR, 1)
        li      a0, 251
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x28(t0)
        li      t2, 4
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1909db2
        sw      t1, 0x1c(t0)

# Operation 10: CORR BCAST CS_CTXB, 315 elements, P = 128
        VCFG    CFG_A0, DESC0(3209, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(128, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xc56304
        VCFG    CFG_S0, DESC0(709, 3, LINEAR, 1)
        li      a0, 315
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x49b246
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x328
        sw      t1, 0x2c(t0)

# Operation 11: CORR BCAST CS_CTX, 41 elements, P = 72
        VCFG    CFG_A0, DESC0(1471, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(72, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x53a0cf
        VCFG    CFG_S0, DESC0(829, 3, LINEAR, 1)
        li      a0, 41
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x19a201e6
        sw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xfcae7b91
        sw      t1, 0x2c(t0)

# Operation 12: CORR ONE CS_CTX, 90 elements, P = 32
        VCFG    CFG_A0, DESC0(1820, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(32, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xda4f70
        VCFG    CFG_S0, DESC0(829, 3, LINEAR, 1)
        li      a0, 90
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x2c(t0)
        li      t2, 24
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x20(t0)
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x968
        sw      t1, 0x2c(t0)
        li      t2, 12
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 13: CORR TWO CS_COMP, 289 elements, P = 12
        VCFG    CFG_A0, DESC0(3183, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x27f30f
        VCFG    CFG_B0, DESC0(554, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(845, 3, LINEAR, 1)
        li      a0, 289
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x30(t0)
        li      t2, 15
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x30(t0)
        li      t2, 16
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 14: DESCR ONE CS_CTX, 26 elements, P = 2
        VCFG    CFG_A0, DESC0(2149, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(2, 0)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x285330
        VCFG    CFG_S0, DESC0(1229, 3, LINEAR, 1)
        li      a0, 26
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x4(t0)
        li      t2, 4
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 15: CORR BCAST CS_CTXB, 314 elements, P = 128
        VCFG    CFG_A0, DESC0(1411, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(128, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xf3de70
        VCFG    CFG_S0, DESC0(1255, 3, LINEAR, 1)
        li      a0, 314
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR

# Operation 16: CORR BCAST CS_CTX, 284 elements, P = 64
        VCFG    CFG_A0, DESC0(3374, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(64, 1)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xd82660
        VCFG    CFG_S0, DESC0(1375, 3, LINEAR, 1)
        li      a0, 284
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x1bfe38d
        sw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1b92322
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1f5fe2d
        sw      t1, 0x18(t0)
        li      t2, 2
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 17: CORR ONE CS_CTX, 82 elements, P = 1
        VCFG    CFG_A0, DESC0(125, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(1, 1)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x8db3d5
        VCFG    CFG_S0, DESC0(1591, 3, LINEAR, 1)
        li      a0, 82
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xd
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xe7303dd8
        sw      t1, 0x2c(t0)

# Operation 18: CORR BCAST CS_CTXB, 309 elements, P = 128
        VCFG    CFG_A0, DESC0(1736, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xc8ca32
        VCFG    CFG_S0, DESC0(2247, 3, LINEAR, 1)
        li      a0, 309
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x14(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1dbb00f3
        sw      t1, 0x20(t0)
        li      t2, 3
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 19: CORR BCAST CS_COMP, 129 elements, P = 64
        VCFG    CFG_A0, DESC0(584, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xb25b9d
        VCFG    CFG_S0, DESC0(2359, 3, LINEAR, 1)
        li      a0, 129
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR

# Operation 20: CORR BCAST CS_CTX, 38 elements, P = 64
        VCFG    CFG_A0, DESC0(2246, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(64, 4)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xe3ff1b
        VCFG    CFG_S0, DESC0(2423, 3, LINEAR, 1)
        li      a0, 38
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR

# Operation 21: CORR ONE CS_CTX, 186 elements, P = 4
        VCFG    CFG_A0, DESC0(2825, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(4, 2)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xa1d735
        VCFG    CFG_S0, DESC0(2423, 3, LINEAR, 1)
        li      a0, 186
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR

# Operation 22: DESCR ONE CS_CTXB, 34 elements, P = 8
        VCFG    CFG_A0, DESC0(2317, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(8, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x52646e
        VCFG    CFG_S0, DESC0(2791, 3, LINEAR, 1)
        li      a0, 34
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1dd1937
        sw      t1, 0x18(t0)

# Operation 23: CORR TWO CS_COMP, 211 elements, P = 12
        VCFG    CFG_A0, DESC0(1721, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(12, 2)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x82d8c1
        VCFG    CFG_B0, DESC0(709, 1, LINEAR, -1)
        VCFG    CFG_S0, DESC0(2825, 3, LINEAR, 1)
        li      a0, 211
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1d439d4
        sw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x9
        sw      t1, 0x2c(t0)
        li      t2, 14
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xff9c9e
        sw      t1, 0x28(t0)

# Operation 24: CORR ONE CS_CTXB, 293 elements, P = 4
        VCFG    CFG_A0, DESC0(766, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(4, 1)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x1d2f5e
        VCFG    CFG_S0, DESC0(3097, 3, LINEAR, 1)
        li      a0, 293
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x2c(t0)
        li      t2, 12
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 25: CORR TWO CS_CTX, 305 elements, P = 12
        VCFG    CFG_A0, DESC0(2688, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xfc7d77
        VCFG    CFG_B0, DESC0(1330, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(3681, 3, LINEAR, 1)
        li      a0, 305
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x8(t0)

# Operation 26: CORR ONE CS_COMP, 136 elements, P = 32
        VCFG    CFG_A0, DESC0(1634, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x7a90ed
        VCFG    CFG_S0, DESC0(4044, 2, LINEAR, 1)
        li      a0, 136
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xc
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x382
        sw      t1, 0x2c(t0)
        li      t2, 24
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x28(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xff
        sw      t1, 0x4(t0)
        WAIT_RETIRED 27

# Operation 27: CORR ONE CS_CTX, 15 elements, P = 1
        VCFG    CFG_A0, DESC0(2431, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xf0f078
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 15
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x9e0
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x22e45b9d
        sw      t1, 0x2c(t0)

# Operation 28: CORR BCAST CS_COMP, 216 elements, P = 64
        VCFG    CFG_A0, DESC0(2707, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 2)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xe50831
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 216
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x20(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xa0685
        sw      t1, 0x24(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x199c2c9
        sw      t1, 0xc(t0)

# Operation 29: CORR ONE CS_CTX, 311 elements, P = 8
        VCFG    CFG_A0, DESC0(3564, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x2b8b9e
        VCFG    CFG_S0, DESC0(120, 2, LINEAR, 1)
        li      a0, 311
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xf71
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xfd1692
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x987e4774
        sw      t1, 0x2c(t0)
        li      t2, 11
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1319ae1
        sw      t1, 0x8(t0)

# Operation 30: CORR TWO CS_CTX, 26 elements, P = 2
        VCFG    CFG_A0, DESC0(1441, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(2, 2)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x4b9245
        VCFG    CFG_B0, DESC0(3894, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(152, 3, LINEAR, 1)
        li      a0, 26
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x20(t0)

# Operation 31: CORR ONE CS_CTXB, 215 elements, P = 0
        VCFG    CFG_A0, DESC0(2839, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x1271ac
        li      a0, 215
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        lw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xf48e6049
        sw      t1, 0x2c(t0)
        li      t2, 12
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x2c(t0)

# Operation 32: CORR ONE CS_CTX, 151 elements, P = 16
        VCFG    CFG_A0, DESC0(757, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 4)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xaaf10a
        VCFG    CFG_S0, DESC0(360, 3, LINEAR, 1)
        li      a0, 151
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x3c
        sw      t1, 0x4(t0)
        li      t2, 34
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 33: CORR TWO CS_COMP, 143 elements, P = 2
        VCFG    CFG_A0, DESC0(968, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(2, 4)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x9a0edd
        VCFG    CFG_B0, DESC0(42, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(424, 2, LINEAR, 1)
        li      a0, 143
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR

# Operation 34: CORR BCAST CS_COMP, 219 elements, P = 72
        VCFG    CFG_A0, DESC0(2943, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x89507b
        VCFG    CFG_S0, DESC0(432, 3, LINEAR, 1)
        li      a0, 219
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xff8
        sw      t1, 0x2c(t0)

# Operation 35: CORR BCAST CS_COMP, 293 elements, P = 64
        VCFG    CFG_A0, DESC0(3700, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x4dd52d
        VCFG    CFG_S0, DESC0(560, 3, LINEAR, 1)
        li      a0, 293
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x2c(t0)
        li      t2, 31
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x2a73a4a8
        sw      t1, 0x2c(t0)

# Operation 36: CORR TWO CS_COMP, 101 elements, P = 2
        VCFG    CFG_A0, DESC0(785, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(2, 2)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x8566e7
        VCFG    CFG_B0, DESC0(46, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(784, 3, LINEAR, 1)
        li      a0, 101
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR

# Operation 37: CORR BCAST CS_COMP, 93 elements, P = 64
        VCFG    CFG_A0, DESC0(3054, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x3de66f
        VCFG    CFG_S0, DESC0(1560, 2, LINEAR, 1)
        li      a0, 93
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x194d82c
        sw      t1, 0x14(t0)
        li      t2, 12
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1fca98d
        sw      t1, 0x18(t0)
        li      t2, 3
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x14(t0)

# Operation 38: CORR ONE CS_CTX, 179 elements, P = 12
        VCFG    CFG_A0, DESC0(3101, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x7d6bd1
        VCFG    CFG_S0, DESC0(1584, 2, LINEAR, 1)
        li      a0, 179
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xb
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x4(t0)
        li      t2, 9
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0xb
        sw      t1, 0x30(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1c73e95
        sw      t1, 0x10(t0)

# Operation 39: CORR BCAST CS_CTX, 176 elements, P = 72
        VCFG    CFG_A0, DESC0(629, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(72, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xfc3ea8
        VCFG    CFG_S0, DESC0(1584, 3, LINEAR, 1)
        li      a0, 176
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x10(t0)
        li      t2, 35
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
