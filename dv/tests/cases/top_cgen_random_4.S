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
        VCFG    CFG_A0, DESC0(2976, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(2, 0)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x2b68be
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 308
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1f6a7c2
        sw      t1, 0x1c(t0)
        li      t2, 14
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0xb
        sw      t1, 0x2c(t0)
        li      t2, 10
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 1: CORR BCAST CS_CTXB, 300 elements, P = 64
        VCFG    CFG_A0, DESC0(1001, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xc6173d
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 300
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x691
        sw      t1, 0x2c(t0)

# Operation 2: DESCR ONE CS_CTXB, 129 elements, P = 16
        VCFG    CFG_A0, DESC0(4084, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(16, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x96c1d
        VCFG    CFG_S0, DESC0(232, 3, LINEAR, 1)
        li      a0, 129
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xd592ae
        sw      t1, 0xc(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x90b
        sw      t1, 0x2c(t0)
        li      t2, 37
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 3: CORR BCAST CS_COMP, 22 elements, P = 72
        VCFG    CFG_A0, DESC0(3523, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(72, 1)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x562abc
        VCFG    CFG_S0, DESC0(308, 2, LINEAR, 1)
        li      a0, 22
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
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
        VCFG    CFG_A0, DESC0(3198, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x3610e4
        VCFG    CFG_S0, DESC0(308, 2, LINEAR, 4)
        li      a0, 239
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR

# Operation 5: CORR TWO CS_CTX, 204 elements, P = 16
        VCFG    CFG_A0, DESC0(1652, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 1)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xd18493
        VCFG    CFG_B0, DESC0(3862, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(361, 3, LINEAR, 1)
        li      a0, 204
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR

# Operation 6: DESCR ONE CS_COMP, 306 elements, P = 1
        VCFG    CFG_A0, DESC0(1136, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(1, 0)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0x14668e
        VCFG    CFG_S0, DESC0(532, 2, LINEAR, 2)
        li      a0, 306
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xc6fa97
        sw      t1, 0x10(t0)
        li      t2, 32
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 7: CORR TWO CS_CTX, 41 elements, P = 1
        VCFG    CFG_A0, DESC0(3554, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(1, 3)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0x112187
        VCFG    CFG_B0, DESC0(1604, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(553, 3, LINEAR, 2)
        li      a0, 41
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x2ad93787
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x5
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xb
        sw      t1, 0x2c(t0)
        li      t2, 20
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 8: DESCR ONE CS_CTX, 251 elements, P = 32
        VCFG    CFG_A0, DESC0(2010, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x5b56a0
        VCFG    CFG_S0, DESC0(1144, 2, LINEAR, 1)
        li      a0, 251
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1d0b5cf
        sw      t1, 0x24(t0)

# Operation 9: CORR TWO CS_COMP, 158 elements, P = 32
        VCFG    CFG_A0, DESC0(3209, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xc56304
        VCFG    CFG_B0, DESC0(2966, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(1395, 2, LINEAR, 4)
        li      a0, 158
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xa
        sw      t1, 0x2c(t0)

# Operation 10: DESCR ONE CS_CTXB, 103 elements, P = 12
        VCFG    CFG_A0, DESC0(631, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x5463ca
        VCFG    CFG_S0, DESC0(1651, 2, LINEAR, 1)
        li      a0, 103
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x9
        sw      t1, 0x2c(t0)
        li      t2, 6
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x4(t0)
        li      t2, 38
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 11: CORR BCAST CS_COMP, 41 elements, P = 64
        VCFG    CFG_A0, DESC0(1820, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xda4f70
        VCFG    CFG_S0, DESC0(1754, 2, LINEAR, 4)
        li      a0, 41
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR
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

# Operation 12: CORR TWO CS_COMP, 289 elements, P = 12
        VCFG    CFG_A0, DESC0(228, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(12, 1)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x754c4b
        VCFG    CFG_B0, DESC0(2845, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(1754, 2, LINEAR, 4)
        li      a0, 289
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        WAIT_RETIRED 13

# Operation 13: CORR TWO CS_CTX, 246 elements, P = 1
        VCFG    CFG_A0, DESC0(565, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xf2ab6e
        VCFG    CFG_B0, DESC0(384, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 246
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x2
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x14f
        sw      t1, 0x2c(t0)
        li      t2, 4
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x1676a58
        sw      t1, 0x28(t0)
        li      t2, 10
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 14: CORR ONE CS_COMP, 43 elements, P = 12
        VCFG    CFG_A0, DESC0(1276, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(12, 4)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x2779bd
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 43
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x5608a4
        sw      t1, 0x18(t0)
        li      t2, 17
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x1b92322
        sw      t1, 0x10(t0)

# Operation 15: DESCR ONE CS_CTX, 218 elements, P = 0
        VCFG    CFG_A0, DESC0(2490, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 1)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x281bca
        VCFG    CFG_S0, DESC0(24, 2, LINEAR, 1)
        li      a0, 218
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x2347681
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x1c(t0)
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xd
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xe7303dd8
        sw      t1, 0x2c(t0)

# Operation 16: CORR BCAST CS_CTXB, 309 elements, P = 128
        VCFG    CFG_A0, DESC0(2094, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(128, 4)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0xc8ca32
        VCFG    CFG_S0, DESC0(242, 2, LINEAR, 1)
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

# Operation 17: CORR BCAST CS_COMP, 129 elements, P = 64
        VCFG    CFG_A0, DESC0(2755, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(64, 4)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xb25b9d
        VCFG    CFG_S0, DESC0(354, 2, LINEAR, 1)
        li      a0, 129
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR

# Operation 18: CORR BCAST CS_CTX, 38 elements, P = 64
        VCFG    CFG_A0, DESC0(149, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(64, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0x7a638e
        VCFG    CFG_S0, DESC0(418, 2, LINEAR, 2)
        li      a0, 38
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xbf969bfc
        sw      t1, 0x2c(t0)

# Operation 19: CORR TWO CS_COMP, 311 elements, P = 16
        VCFG    CFG_A0, DESC0(3377, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0xc108d4
        VCFG    CFG_B0, DESC0(2447, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(418, 2, LINEAR, 1)
        li      a0, 311
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x0
        sw      t1, 0x2c(t0)

# Operation 20: CORR TWO CS_CTXB, 210 elements, P = 16
        VCFG    CFG_A0, DESC0(2097, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(16, 2)
        VCFG    CFG_CTXBASE, 1
        VCFG    CFG_CODE, 0x7b37f
        VCFG    CFG_B0, DESC0(3301, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(722, 2, LINEAR, 1)
        li      a0, 210
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0x43ca22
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
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xfd84d835
        sw      t1, 0x2c(t0)
        li      t2, 6
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 21: DESCR ONE CS_CTX, 60 elements, P = 12
        VCFG    CFG_A0, DESC0(620, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 1)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xc1849b
        VCFG    CFG_S0, DESC0(930, 2, LINEAR, 1)
        li      a0, 60
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xa1a
        sw      t1, 0x2c(t0)

# Operation 22: CORR BCAST CS_CTXB, 85 elements, P = 64
        VCFG    CFG_A0, DESC0(405, 0, LINEAR, -1)
        VCFG    CFG_POST, POST(64, 0)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0xaf2258
        VCFG    CFG_S0, DESC0(990, 2, LINEAR, 1)
        li      a0, 85
        li      a1, 0x0
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xc
        sw      t1, 0x2c(t0)
        li      t2, 31
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0xdc28e2
        sw      t1, 0x14(t0)

# Operation 23: CORR ONE CS_CTX, 80 elements, P = 12
        VCFG    CFG_A0, DESC0(1951, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 2)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xf06533
        VCFG    CFG_S0, DESC0(1006, 2, LINEAR, 2)
        li      a0, 80
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xff
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x3
        sw      t1, 0x2c(t0)
        li      t2, 21
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x10(t0)

# Operation 24: CORR ONE CS_CTX, 194 elements, P = 32
        VCFG    CFG_A0, DESC0(47, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(32, 3)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x728b88
        VCFG    CFG_S0, DESC0(1102, 2, LINEAR, 2)
        li      a0, 194
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x98f
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x10dd173
        sw      t1, 0x28(t0)
        li      t2, 40
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xa0685
        sw      t1, 0x24(t0)

# Operation 25: DESCR ONE CS_CTXB, 120 elements, P = 2
        VCFG    CFG_A0, DESC0(1097, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(2, 1)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x3bc77d
        VCFG    CFG_S0, DESC0(1198, 2, LINEAR, 1)
        li      a0, 120
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xeda
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0xf71
        sw      t1, 0x2c(t0)

# Operation 26: CORR TWO CS_COMP, 102 elements, P = 32
        VCFG    CFG_A0, DESC0(605, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(32, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0xfcdd47
        VCFG    CFG_B0, DESC0(1302, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(1318, 2, LINEAR, 1)
        li      a0, 102
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x1dfc
        sw      t1, 0x0(t0)
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x24(t0)
        li      t2, 12
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xf36fc7
        sw      t1, 0x10(t0)
        li      t0, MBP_CGEN_CTX(4)
        li      t1, 0xc2a
        sw      t1, 0x2c(t0)
        li      t2, 4
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 27: CORR TWO CS_CTXB, 25 elements, P = 0
        VCFG    CFG_A0, DESC0(590, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 1)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xad5873
        VCFG    CFG_B0, DESC0(655, 1, LINEAR, 1)
        li      a0, 25
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR

# Operation 28: CORR BCAST CS_CTX, 90 elements, P = 64
        VCFG    CFG_A0, DESC0(763, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(64, 0)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xf4b3c7
        VCFG    CFG_S0, DESC0(1366, 2, LINEAR, 1)
        li      a0, 90
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0xa3f807b2
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(2)
        li      t1, 0x16110162
        sw      t1, 0x20(t0)
        li      t2, 9
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        lw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x8dddfc
        sw      t1, 0x28(t0)
        li      t2, 38
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 29: DESCR ONE CS_COMP, 38 elements, P = 0
        VCFG    CFG_A0, DESC0(2230, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(0, 4)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0xc6388a
        VCFG    CFG_S0, DESC0(1390, 2, LINEAR, 1)
        li      a0, 38
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x8(t0)
        li      t0, MBP_CGEN_CTX(7)
        li      t1, 0x73d3621f
        sw      t1, 0x2c(t0)
        li      t2, 31
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x1ef15b0
        sw      t1, 0x24(t0)
        li      t2, 38
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x8(t0)

# Operation 30: CORR TWO CS_CTXB, 109 elements, P = 32
        VCFG    CFG_A0, DESC0(2204, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 2)
        VCFG    CFG_CTXBASE, 2
        VCFG    CFG_CODE, 0x50b0dd
        VCFG    CFG_B0, DESC0(796, 1, LINEAR, 3)
        VCFG    CFG_S0, DESC0(1428, 2, LINEAR, 2)
        li      a0, 109
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0xf
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x3
        sw      t1, 0x0(t0)

# Operation 31: CORR ONE CS_CTX, 192 elements, P = 16
        VCFG    CFG_A0, DESC0(3616, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(16, 3)
        VCFG    CFG_CTXBASE, 4
        VCFG    CFG_CODE, 0x81fefb
        VCFG    CFG_S0, DESC0(1524, 2, LINEAR, 1)
        li      a0, 192
        li      a1, 0x0
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x6
        sw      t1, 0x2c(t0)
        li      t2, 11
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(6)
        li      t1, 0x157d
        sw      t1, 0x0(t0)

# Operation 32: CORR ONE CS_CTX, 179 elements, P = 12
        VCFG    CFG_A0, DESC0(1756, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 5
        VCFG    CFG_CODE, 0xefd4ec
        VCFG    CFG_S0, DESC0(1620, 2, LINEAR, 4)
        li      a0, 179
        li      a1, 0x80000000
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x26be3
        sw      t1, 0x4(t0)
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x2
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        lw      t1, 0x18(t0)
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x18(t0)
        WAIT_RETIRED 33

# Operation 33: CORR TWO CS_CTXB, 262 elements, P = 1
        VCFG    CFG_A0, DESC0(3564, 0, LINEAR, 4)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x936a7f
        VCFG    CFG_B0, DESC0(1339, 1, LINEAR, 4)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 4)
        li      a0, 262
        li      a1, 0x80000000
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x8
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x767a7e
        sw      t1, 0x1c(t0)

# Operation 34: CORR TWO CS_CTXB, 215 elements, P = 1
        VCFG    CFG_A0, DESC0(3530, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(1, 2)
        VCFG    CFG_CTXBASE, 7
        VCFG    CFG_CODE, 0xe1dd81
        VCFG    CFG_B0, DESC0(2297, 1, LINEAR, 2)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 215
        li      a1, 0x0
        VALU    OP_CORR, LM_TWO + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x1151fd8
        sw      t1, 0x10(t0)
        WAIT_RETIRED 35

# Operation 35: CORR BCAST CS_CTXB, 309 elements, P = 64
        VCFG    CFG_A0, DESC0(3909, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(64, 2)
        VCFG    CFG_CTXBASE, 0
        VCFG    CFG_CODE, 0xbe0b6d
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 4)
        li      a0, 309
        li      a1, 0x80000000
        VALU    OP_CORR, LM_BCAST + CS_CTXB + CLR
        li      t0, MBP_CGEN_CTX(2)
        lw      t1, 0x20(t0)
        li      t2, 2
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(7)
        lw      t1, 0x24(t0)

# Operation 36: DESCR ONE CS_CTX, 176 elements, P = 2
        VCFG    CFG_A0, DESC0(3680, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(2, 4)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x461c6b
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 2)
        li      a0, 176
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR

# Operation 37: DESCR ONE CS_CTX, 126 elements, P = 4
        VCFG    CFG_A0, DESC0(1336, 0, LINEAR, 2)
        VCFG    CFG_POST, POST(4, 1)
        VCFG    CFG_CTXBASE, 3
        VCFG    CFG_CODE, 0x163e8
        VCFG    CFG_S0, DESC0(352, 2, LINEAR, 1)
        li      a0, 126
        li      a1, 0x0
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(3)
        li      t1, 0x8
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(5)
        li      t1, 0x93c
        sw      t1, 0x2c(t0)
        li      t2, 22
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(1)
        li      t1, 0x313489
        sw      t1, 0x10(t0)
        li      t2, 22
1:      addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, MBP_CGEN_CTX(0)
        lw      t1, 0x18(t0)
        li      t2, 16
1:      addi    t2, t2, -1
        bnez    t2, 1b

# Operation 38: DESCR ONE CS_COMP, 200 elements, P = 12
        VCFG    CFG_A0, DESC0(1203, 0, LINEAR, 1)
        VCFG    CFG_POST, POST(12, 3)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x834b45
        VCFG    CFG_S0, DESC0(478, 2, LINEAR, 1)
        li      a0, 200
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_COMP + CLR

# Operation 39: DESCR ONE CS_CTX, 88 elements, P = 32
        VCFG    CFG_A0, DESC0(3614, 0, LINEAR, 3)
        VCFG    CFG_POST, POST(32, 2)
        VCFG    CFG_CTXBASE, 6
        VCFG    CFG_CODE, 0x3f3bdf
        VCFG    CFG_S0, DESC0(678, 2, LINEAR, 4)
        li      a0, 88
        li      a1, 0x80000000
        VALU    OP_DESCR, LM_ONE + CS_CTX + CLR
        li      t0, MBP_CGEN_CTX(0)
        li      t1, 0x904a4940
        sw      t1, 0x2c(t0)
        li      t0, MBP_CGEN_CTX(4)
        lw      t1, 0x2c(t0)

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
