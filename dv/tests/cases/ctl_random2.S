# ============================================================================
# ctl_random2.S  Random RV32IM program from seed 2, made by gen_ctl_random.py
# ============================================================================

        .text
        .globl  main
main:
        mv      s2, ra
        .option push
        .option norelax
        la      tp, _start
        .option pop
        li      s0, 0x00010800
        li      x5, 0xf2a4d27b
        li      x6, 0x177219d3
        li      x7, 0xfffffffe
        li      x10, 0xfffffffe
        li      x11, 0x4ee207f8
        li      x12, 0x00000001
        li      x13, 0x94c9c950
        li      x14, 0xffed9235
        li      x15, 0x64be8049
        li      x16, 0xdc38f519
        li      x17, 0xf30b94fa
        li      x19, 0xef8acd12
        li      x20, 0x44ab6cce
        li      x21, 0xdefc044a
        li      x22, 0x7fffffff
        li      x23, 0xe8624fab
        li      x24, 0xe44c5055
        li      x25, 0x2a1be9cd
        li      x26, 0x3c729578
        li      x27, 0x00000001
        li      x28, 0x22fe99a2
        li      x29, 0x5c14bc4a
        li      x30, 0xacaab39e
        li      x31, 0xfec3f6b3
        sw      x22, 0(s0)
        sw      x21, 4(s0)
        sw      x31, 8(s0)
        sw      x24, 12(s0)
        sw      x19, 16(s0)
        sw      x26, 20(s0)
        sw      x19, 24(s0)
        sw      x19, 28(s0)
        sw      x22, 32(s0)
        sw      x12, 36(s0)
        sw      x20, 40(s0)
        sw      x30, 44(s0)
        sw      x31, 48(s0)
        sw      x22, 52(s0)
        sw      x28, 56(s0)
        sw      x24, 60(s0)
        sw      x14, 64(s0)
        sw      x23, 68(s0)
        sw      x15, 72(s0)
        sw      x23, 76(s0)
        sw      x24, 80(s0)
        sw      x24, 84(s0)
        sw      x19, 88(s0)
        sw      x29, 92(s0)
        sw      x22, 96(s0)
        sw      x22, 100(s0)
        sw      x19, 104(s0)
        sw      x26, 108(s0)
        sw      x31, 112(s0)
        sw      x25, 116(s0)
        sw      x31, 120(s0)
        sw      x22, 124(s0)
        sw      x23, 128(s0)
        sw      x29, 132(s0)
        sw      x14, 136(s0)
        sw      x17, 140(s0)
        sw      x30, 144(s0)
        sw      x12, 148(s0)
        sw      x27, 152(s0)
        sw      x15, 156(s0)
        sw      x23, 160(s0)
        sw      x16, 164(s0)
        sw      x16, 168(s0)
        sw      x30, 172(s0)
        sw      x24, 176(s0)
        sw      x25, 180(s0)
        sw      x24, 184(s0)
        sw      x24, 188(s0)
        sw      x28, 192(s0)
        sw      x27, 196(s0)
        sw      x26, 200(s0)
        sw      x21, 204(s0)
        sw      x16, 208(s0)
        sw      x31, 212(s0)
        sw      x13, 216(s0)
        sw      x23, 220(s0)
        sw      x24, 224(s0)
        sw      x19, 228(s0)
        sw      x29, 232(s0)
        sw      x27, 236(s0)
        sw      x7, 240(s0)
        sw      x17, 244(s0)
        sw      x31, 248(s0)
        sw      x5, 252(s0)
        jal     ra, random_leaf_2
        jal     ra, random_leaf_1
        slt     x10, x11, x14
        jal     ra, random_leaf_1
        mul     x5, x7, x0
        lbu     x6, 0(s0)
        lb      x27, 2(s0)
        andi    x23, x0, -1674
        jal     ra, random_leaf_4
        li      s1, 2
.Lr1:
        lh      x0, 52(s0)
        sw      x17, 200(s0)
        auipc   x27, 294795
        sub     x27, x27, tp
        add     x12, x28, x30
        addi    s1, s1, -1
        bnez    s1, .Lr1
        jal     ra, random_leaf_2
        beq     x26, x27, .Lr2
        mulh    x5, x20, x10
        sra     x14, x5, x22
.Lr2:
        lui     x31, 107447
        sw      x29, 92(s0)
        lw      x16, 60(s0)
        lui     x29, 32971
        lhu     x26, 236(s0)
        slt     x0, x31, x23
        mulh    x11, x20, x15
        auipc   x5, 1044275
        sub     x5, x5, tp
        auipc   x19, 878635
        sub     x19, x19, tp
        sh      x23, 202(s0)
        mulh    x30, x26, x26
        add     x21, x7, x29
        sltu    x29, x17, x24
        mulhu   x15, x12, x30
        auipc   x26, 803736
        sub     x26, x26, tp
        lw      x20, 24(s0)
        andi    x28, x25, -1382
        sb      x29, 96(s0)
        srai    x17, x30, 11
        lbu     x10, 197(s0)
        lui     x23, 910998
        mulh    x30, x7, x23
        lh      x24, 234(s0)
        auipc   x19, 282843
        sub     x19, x19, tp
        mul     x5, x22, x19
        div     x29, x28, x30
        srai    x28, x16, 5
        slt     x11, x28, x6
        sw      x10, 140(s0)
        srli    x19, x19, 10
        srli    x11, x22, 20
        slli    x29, x12, 17
        li      s1, 4
.Lr3:
        sh      x30, 164(s0)
        sw      x28, 148(s0)
        mulhsu  x12, x19, x7
        rem     x10, x19, x31
        addi    s1, s1, -1
        bnez    s1, .Lr3
        srli    x16, x11, 6
        sh      x19, 128(s0)
        and     x14, x6, x19
        and     x21, x15, x24
        lw      x6, 200(s0)
        remu    x17, x27, x26
        jal     ra, random_leaf_4
        sub     x26, x29, x12
        mulhsu  x15, x19, x5
        auipc   x28, 292547
        sub     x28, x28, tp
        or      x6, x0, x5
        mulh    x19, x11, x14
        andi    x28, x27, -713
        slli    x13, x13, 27
        sw      x16, 48(s0)
        mul     x21, x30, x10
        andi    x20, x28, 102
        lb      x27, 114(s0)
        andi    x11, x25, 1752
        auipc   x17, 141618
        sub     x17, x17, tp
        slt     x10, x31, x5
        sll     x26, x13, x11
        lhu     x27, 176(s0)
        sll     x13, x26, x7
        sltiu   x27, x26, -350
        srli    x5, x17, 21
        lhu     x26, 8(s0)
        xori    x28, x15, -102
        and     x14, x30, x17
        mulhsu  x28, x6, x14
        jal     ra, random_leaf_4
        li      s1, 1
.Lr4:
        mul     x13, x6, x7
        xori    x24, x19, -1473
        sb      x0, 143(s0)
        sltu    x17, x6, x28
        addi    s1, s1, -1
        bnez    s1, .Lr4
        jal     ra, random_leaf_1
        bltu    x29, x30, .Lr5
        mulh    x6, x19, x29
.Lr5:
        beq     x19, x28, .Lr6
        sw      x0, 76(s0)
        slli    x0, x25, 27
.Lr6:
        lb      x31, 8(s0)
        sh      x6, 10(s0)
        sb      x19, 206(s0)
        xori    x14, x10, -1393
        blt     x14, x24, .Lr7
        slti    x11, x19, 1556
        sw      x27, 228(s0)
        sb      x12, 11(s0)
.Lr7:
        jal     ra, random_leaf_4
        blt     x23, x21, .Lr8
        sltu    x6, x27, x21
        lw      x29, 244(s0)
        mulhsu  x24, x22, x14
.Lr8:
        rem     x31, x29, x10
        andi    x31, x20, 923
        sb      x28, 75(s0)
        rem     x31, x21, x17
        ori     x15, x29, -1719
        srl     x0, x17, x31
        sh      x14, 204(s0)
        add     x0, x0, x30
        mulhu   x27, x23, x26
        xori    x16, x20, 1764
        lbu     x19, 187(s0)
        lbu     x22, 115(s0)
        mulhu   x20, x31, x12
        sb      x31, 248(s0)
        sll     x5, x22, x13
        sltiu   x0, x10, 1823
        sub     x11, x22, x28
        lui     x30, 437042
        lui     x16, 708182
        sub     x27, x16, x28
        lbu     x15, 14(s0)
        andi    x30, x19, -443
        addi    x17, x31, -927
        lhu     x16, 182(s0)
        srai    x31, x7, 9
        jal     ra, random_leaf_2
        xori    x17, x12, -1742
        lhu     x24, 176(s0)
        sb      x20, 64(s0)
        addi    x28, x25, -596
        xor     x14, x29, x10
        xor     x26, x15, x14
        auipc   x12, 972085
        sub     x12, x12, tp
        xor     x0, x13, x20
        lh      x24, 130(s0)
        lw      x20, 212(s0)
        sb      x26, 215(s0)
        remu    x25, x5, x21
        sw      x15, 240(s0)
        slt     x31, x13, x24
        bne     x16, x11, .Lr9
.Lr9:
        bgeu    x25, x0, .Lr10
.Lr10:
        li      s1, 5
.Lr11:
        or      x14, x13, x14
        sw      x28, 132(s0)
        div     x6, x23, x17
        addi    s1, s1, -1
        bnez    s1, .Lr11
        bgeu    x0, x22, .Lr12
.Lr12:
        lw      x0, 128(s0)
        div     x20, x23, x30
        auipc   x6, 320926
        sub     x6, x6, tp
        divu    x28, x25, x29
        add     x31, x24, x0
        andi    x15, x29, -514
        sltu    x27, x25, x26
        srai    x12, x5, 12
        sub     x28, x11, x14
        sltiu   x20, x7, 995
        xori    x29, x0, -901
        blt     x27, x27, .Lr13
        sw      x14, 92(s0)
        sb      x11, 236(s0)
        sub     x19, x11, x13
.Lr13:
        add     x17, x31, x6
        add     x24, x13, x7
        mul     x26, x24, x31
        lui     x14, 561673
        auipc   x27, 63915
        sub     x27, x27, tp
        jal     ra, random_leaf_1
        jal     ra, random_leaf_4
        sw      x14, 168(s0)
        li      s1, 3
.Lr14:
        sll     x15, x10, x27
        addi    s1, s1, -1
        bnez    s1, .Lr14
        li      s1, 4
.Lr15:
        add     x22, x20, x17
        rem     x29, x30, x25
        addi    s1, s1, -1
        bnez    s1, .Lr15
        beq     x24, x15, .Lr16
.Lr16:
        sb      x14, 84(s0)
        sh      x21, 64(s0)
        sltu    x30, x6, x6
        srai    x19, x30, 10
        slt     x0, x15, x14
        bltu    x22, x5, .Lr17
.Lr17:
        lhu     x16, 86(s0)
        and     x10, x5, x6
        lhu     x27, 164(s0)
        slt     x11, x17, x6
        li      s1, 1
.Lr18:
        srl     x20, x30, x0
        sltu    x10, x15, x31
        addi    s1, s1, -1
        bnez    s1, .Lr18
        srl     x31, x26, x21
        mulhsu  x21, x5, x5
        add     x7, x25, x17
        ori     x29, x15, 114
        slti    x21, x7, -1176
        div     x26, x21, x27
        sh      x25, 10(s0)
        div     x27, x5, x29
        lb      x20, 217(s0)
        sh      x20, 136(s0)
        xor     x13, x15, x29
        sb      x21, 25(s0)
        rem     x13, x6, x21
        sltu    x30, x22, x30
        sh      x23, 234(s0)
        bne     x20, x0, .Lr19
        lw      x10, 212(s0)
        sb      x25, 175(s0)
.Lr19:
        sb      x17, 130(s0)
        or      x10, x23, x22
        lui     x5, 674539
        add     x15, x21, x29
        ori     x26, x26, -261
        sw      x14, 156(s0)
        or      x30, x23, x0
        srl     x17, x12, x16
        xori    x29, x22, -680
        lb      x14, 232(s0)
        mulhu   x10, x20, x26
        li      s1, 2
.Lr20:
        sltiu   x31, x19, -568
        addi    s1, s1, -1
        bnez    s1, .Lr20
        slli    x0, x17, 15
        sh      x29, 70(s0)
        mulh    x11, x17, x26
        sw      x6, 204(s0)
        sh      x22, 46(s0)
        sb      x29, 179(s0)
        bltu    x29, x30, .Lr21
        mulhu   x11, x24, x13
        xor     x0, x25, x12
        sltiu   x0, x11, -893
.Lr21:
        andi    x6, x17, -828
        sra     x14, x14, x14
        mulhu   x23, x6, x26
        addi    x10, x17, -56
        sw      x23, 112(s0)
        lui     x23, 621350
        bge     x7, x21, .Lr22
.Lr22:
        lbu     x19, 182(s0)
        sb      x7, 136(s0)
        sltiu   x16, x30, -1343
        andi    x26, x14, 724
        lui     x7, 155139
        andi    x19, x23, 836
        sh      x11, 128(s0)
        xor     x20, x31, x24
        auipc   x23, 147518
        sub     x23, x23, tp
        sw      x29, 244(s0)
        remu    x24, x20, x28
        lbu     x0, 102(s0)
        mulhu   x0, x25, x31
        bltu    x7, x16, .Lr23
        slli    x16, x31, 15
.Lr23:
        sw      x24, 132(s0)
        li      s1, 1
.Lr24:
        auipc   x5, 500117
        sub     x5, x5, tp
        sltiu   x30, x22, 376
        sltiu   x30, x25, 554
        addi    s1, s1, -1
        bnez    s1, .Lr24
        bgeu    x25, x29, .Lr25
        lui     x26, 549016
.Lr25:
        bge     x29, x26, .Lr26
        srai    x31, x27, 2
        sh      x22, 104(s0)
.Lr26:
        li      s1, 3
.Lr27:
        lh      x25, 206(s0)
        andi    x31, x28, -364
        rem     x20, x12, x29
        sh      x6, 212(s0)
        add     x15, x5, x17
        lui     x20, 76688
        addi    s1, s1, -1
        bnez    s1, .Lr27
        bge     x12, x23, .Lr28
.Lr28:
        jal     ra, random_leaf_1
        li      s1, 4
.Lr29:
        slt     x25, x7, x29
        andi    x27, x27, 813
        remu    x15, x0, x5
        addi    s1, s1, -1
        bnez    s1, .Lr29
        li      s1, 5
.Lr30:
        rem     x21, x31, x16
        addi    s1, s1, -1
        bnez    s1, .Lr30
        lhu     x11, 184(s0)
        mul     x17, x27, x26
        sb      x12, 65(s0)
        div     x10, x17, x0
        sb      x12, 151(s0)
        lhu     x30, 130(s0)
        sw      x5, 28(s0)
        andi    x29, x30, 1087
        remu    x22, x31, x28
        slli    x6, x5, 5
        slt     x5, x19, x23
        sh      x6, 120(s0)
        sra     x20, x13, x20
        sh      x10, 198(s0)
        bge     x6, x14, .Lr31
        slt     x28, x5, x16
        sra     x5, x27, x26
        sltiu   x7, x0, -902
.Lr31:
        li      s1, 1
.Lr32:
        divu    x25, x25, x12
        slt     x12, x15, x26
        sub     x20, x24, x17
        mul     x5, x16, x29
        slti    x26, x27, -1307
        addi    s1, s1, -1
        bnez    s1, .Lr32
        jal     ra, random_leaf_4
        li      s1, 1
.Lr33:
        mulh    x16, x7, x25
        sub     x11, x23, x25
        lui     x7, 501404
        addi    s1, s1, -1
        bnez    s1, .Lr33
        blt     x28, x28, .Lr34
        lhu     x24, 6(s0)
.Lr34:
        li      s1, 1
.Lr35:
        and     x6, x7, x28
        or      x14, x26, x16
        sh      x6, 98(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr35
        sltu    x19, x12, x13
        sb      x27, 137(s0)
        srai    x25, x14, 21
        srl     x26, x19, x0
        xori    x13, x5, -552
        mulh    x23, x5, x17
        li      s1, 2
.Lr36:
        add     x10, x27, x11
        lb      x19, 121(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr36
        beq     x15, x28, .Lr37
        lhu     x31, 114(s0)
        slt     x22, x15, x19
        xori    x10, x19, -676
.Lr37:
        li      s1, 4
.Lr38:
        mulh    x25, x16, x30
        sb      x22, 253(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr38
        jal     ra, random_leaf_3
        lui     x10, 191091
        mulhu   x16, x13, x13
        srai    x26, x24, 14
        lbu     x0, 129(s0)
        divu    x14, x22, x27
        lhu     x22, 110(s0)
        xor     x10, x27, x10
        jal     ra, random_leaf_4
        srl     x14, x31, x25
        sh      x24, 114(s0)
        sltu    x10, x13, x25
        bgeu    x16, x29, .Lr39
.Lr39:
        lui     x22, 572165
        sh      x13, 196(s0)
        sltiu   x21, x5, -369
        auipc   x12, 743998
        sub     x12, x12, tp
        divu    x0, x29, x19
        mul     x16, x14, x16
        slti    x19, x19, 865
        sll     x19, x6, x7
        slli    x28, x12, 0
        auipc   x16, 449667
        sub     x16, x16, tp
        sra     x10, x0, x11
        lhu     x19, 52(s0)
        addi    x29, x5, -590
        srli    x5, x6, 1
        li      s1, 5
.Lr40:
        and     x29, x31, x27
        sb      x0, 32(s0)
        sh      x31, 62(s0)
        sb      x27, 7(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr40
        andi    x11, x21, 1334
        add     x16, x16, x12
        mulhu   x11, x31, x0
        lbu     x30, 78(s0)
        slli    x20, x29, 20
        divu    x7, x7, x10
        rem     x20, x28, x26
        sh      x31, 6(s0)
        divu    x17, x25, x5
        sb      x13, 46(s0)
        li      s1, 1
.Lr41:
        lb      x21, 140(s0)
        sh      x23, 174(s0)
        mul     x17, x24, x28
        lh      x7, 98(s0)
        or      x6, x24, x25
        lui     x20, 1036920
        addi    s1, s1, -1
        bnez    s1, .Lr41
        remu    x0, x26, x19
        bgeu    x16, x11, .Lr42
.Lr42:
        sll     x15, x0, x12
        xor     x0, x17, x22
        sra     x5, x30, x5
        sltu    x21, x15, x10
        mulhsu  x31, x13, x7
        lb      x31, 109(s0)
        divu    x5, x25, x11
        bge     x23, x19, .Lr43
        srli    x29, x29, 13
        srai    x16, x31, 14
.Lr43:
        mul     x25, x25, x31
        sb      x31, 236(s0)
        slti    x12, x11, 468
        divu    x15, x15, x12
        sw      x20, 176(s0)
        lbu     x14, 45(s0)
        slt     x15, x13, x11
        auipc   x24, 712361
        sub     x24, x24, tp
        sb      x23, 158(s0)
        mul     x10, x21, x23
        add     x24, x6, x15
        li      s1, 1
.Lr44:
        lui     x25, 805536
        sw      x30, 120(s0)
        sltiu   x0, x30, 1965
        srai    x13, x16, 21
        addi    s1, s1, -1
        bnez    s1, .Lr44
        li      s1, 5
.Lr45:
        sh      x15, 172(s0)
        lw      x7, 76(s0)
        sra     x31, x17, x11
        addi    s1, s1, -1
        bnez    s1, .Lr45
        bge     x20, x16, .Lr46
        or      x0, x0, x31
        xori    x12, x31, -933
.Lr46:
        xor     x19, x19, x24
        lh      x30, 8(s0)
        sub     x15, x17, x6
        mulhsu  x23, x27, x29
        srli    x15, x13, 29
        sh      x26, 138(s0)
        sltiu   x26, x31, 1933
        ori     x7, x15, -1060
        addi    x23, x20, 478
        sub     x22, x25, x28
        ori     x14, x26, 899
        auipc   x22, 777026
        sub     x22, x22, tp
        add     x25, x22, x19
        slti    x28, x23, 1383
        lh      x13, 140(s0)
        ori     x30, x19, -484
        bge     x14, x20, .Lr47
.Lr47:
        sub     x17, x25, x13
        lh      x14, 82(s0)
        srai    x0, x6, 26
        add     x16, x19, x10
        divu    x31, x5, x25
        sub     x25, x28, x12
        lhu     x30, 168(s0)
        and     x7, x0, x13
        sub     x22, x10, x30
        li      s1, 5
.Lr48:
        auipc   x31, 999911
        sub     x31, x31, tp
        lh      x5, 24(s0)
        srai    x5, x22, 18
        addi    s1, s1, -1
        bnez    s1, .Lr48
        jal     ra, random_leaf_1
        jal     ra, random_leaf_2
        srl     x31, x13, x16
        bne     x15, x15, .Lr49
        lh      x0, 56(s0)
        sltu    x29, x29, x28
        lh      x23, 30(s0)
.Lr49:
        bltu    x17, x30, .Lr50
        lb      x0, 44(s0)
        remu    x0, x5, x16
        addi    x5, x6, -55
.Lr50:
        blt     x10, x17, .Lr51
.Lr51:
        li      s1, 4
.Lr52:
        or      x6, x31, x29
        sll     x31, x17, x28
        sltiu   x29, x31, -450
        sh      x16, 124(s0)
        sh      x11, 132(s0)
        sh      x15, 92(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr52
        lhu     x12, 218(s0)
        slti    x10, x21, -1332
        divu    x19, x16, x16
        lw      x20, 160(s0)
        blt     x29, x5, .Lr53
        mulh    x6, x10, x24
        sh      x19, 82(s0)
        sra     x14, x10, x21
.Lr53:
        bltu    x14, x10, .Lr54
.Lr54:
        beq     x12, x6, .Lr55
        sh      x5, 62(s0)
        divu    x20, x20, x11
        rem     x31, x11, x23
.Lr55:
        sw      x16, 152(s0)
        sub     x17, x14, x0
        lui     x5, 842462
        mulh    x24, x20, x21
        sw      x10, 204(s0)
        srl     x24, x24, x25
        add     x10, x17, x23
        or      x23, x25, x26
        sltu    x27, x26, x14
        addi    x25, x19, 57
        sltu    x21, x0, x17
        mul     x20, x13, x24
        xor     x10, x7, x14
        sra     x24, x19, x20
        slti    x16, x13, 2033
        div     x28, x19, x16
        lbu     x15, 76(s0)
        slli    x24, x25, 4
        lh      x13, 66(s0)
        srai    x13, x30, 18
        sltu    x6, x7, x6
        sltu    x6, x23, x15
        sltiu   x20, x31, -1674
        lhu     x11, 220(s0)
        sb      x11, 203(s0)
        ori     x14, x27, -1089
        li      s1, 3
.Lr56:
        sb      x21, 30(s0)
        srl     x7, x28, x10
        addi    s1, s1, -1
        bnez    s1, .Lr56
        auipc   x15, 69409
        sub     x15, x15, tp
        andi    x28, x14, -994
        lui     x30, 646496
        sll     x16, x15, x16
        mul     x20, x24, x26
        add     x24, x30, x31
        sh      x16, 212(s0)
        li      s1, 4
.Lr57:
        sltu    x10, x17, x12
        lhu     x28, 26(s0)
        auipc   x29, 844
        sub     x29, x29, tp
        andi    x19, x16, -2047
        sltiu   x15, x19, 370
        addi    s1, s1, -1
        bnez    s1, .Lr57
        add     x15, x13, x0
        and     x19, x11, x25
        lw      x20, 204(s0)
        add     x0, x13, x20
        sb      x5, 18(s0)
        auipc   x22, 405755
        sub     x22, x22, tp
        auipc   x15, 362681
        sub     x15, x15, tp
        sltu    x25, x10, x31
        and     x27, x27, x25
        sltiu   x30, x5, 600
        lhu     x14, 90(s0)
        and     x21, x5, x11
        sw      x10, 156(s0)
        lhu     x17, 144(s0)
        div     x12, x25, x16
        li      s1, 4
.Lr58:
        sh      x26, 12(s0)
        sub     x12, x29, x16
        lbu     x16, 253(s0)
        slti    x25, x16, -1293
        addi    s1, s1, -1
        bnez    s1, .Lr58
        sh      x23, 34(s0)
        div     x22, x19, x20
        remu    x27, x26, x31
        bltu    x29, x30, .Lr59
        mul     x21, x5, x6
        sw      x11, 168(s0)
        sb      x11, 126(s0)
.Lr59:
        bne     x6, x24, .Lr60
.Lr60:
        li      s1, 2
.Lr61:
        slli    x21, x24, 12
        and     x24, x16, x13
        slti    x23, x7, 23
        mulhu   x15, x16, x14
        addi    x28, x23, 20
        addi    s1, s1, -1
        bnez    s1, .Lr61
        bne     x16, x14, .Lr62
        srli    x13, x16, 27
        ori     x25, x17, -1115
.Lr62:
        sll     x20, x27, x16
        srli    x20, x30, 10
        lhu     x23, 18(s0)
        srl     x28, x5, x5
        mul     x13, x29, x0
        bge     x5, x31, .Lr63
        lw      x19, 36(s0)
        sub     x31, x29, x10
.Lr63:
        li      s1, 5
.Lr64:
        sra     x27, x28, x14
        divu    x16, x15, x21
        sub     x7, x13, x19
        xori    x6, x20, 1806
        sw      x0, 236(s0)
        lh      x15, 154(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr64
        andi    x20, x26, 744
        lbu     x26, 139(s0)
        sra     x5, x6, x27
        auipc   x25, 522784
        sub     x25, x25, tp
        andi    x28, x21, 39
        sh      x5, 56(s0)
        mul     x23, x17, x20
        srli    x25, x23, 26
        sltu    x23, x6, x20
        divu    x31, x29, x7
        sb      x6, 150(s0)
        or      x16, x12, x23
        lbu     x12, 165(s0)
        slli    x10, x21, 25
        sltiu   x27, x12, 1110
        sh      x0, 186(s0)
        or      x27, x19, x11
        sh      x23, 64(s0)
        lbu     x30, 196(s0)
        sltu    x29, x20, x13
        sh      x17, 14(s0)
        sltiu   x5, x16, -1582
        srli    x14, x5, 8
        srl     x20, x6, x28
        sw      x19, 156(s0)
        jal     ra, random_leaf_1
        li      s1, 4
.Lr65:
        sub     x17, x23, x6
        addi    s1, s1, -1
        bnez    s1, .Lr65
        li      s1, 1
.Lr66:
        xor     x28, x14, x13
        lui     x0, 839710
        slti    x10, x10, 1671
        addi    s1, s1, -1
        bnez    s1, .Lr66
        jal     ra, random_leaf_3
        li      s1, 5
.Lr67:
        slt     x21, x14, x25
        xori    x17, x27, 557
        add     x19, x25, x11
        sra     x31, x5, x19
        addi    s1, s1, -1
        bnez    s1, .Lr67
        or      x14, x13, x19
        add     x10, x28, x20
        mul     x23, x29, x10
        andi    x0, x15, 753
        li      s1, 4
.Lr68:
        and     x20, x19, x7
        srl     x21, x16, x31
        addi    s1, s1, -1
        bnez    s1, .Lr68
        beq     x28, x29, .Lr69
        mulhsu  x29, x10, x10
        sll     x15, x21, x5
.Lr69:
        jal     ra, random_leaf_2
        slt     x11, x24, x24
        sltiu   x6, x19, 729
        slti    x13, x29, 462
        sb      x27, 109(s0)
        srai    x17, x0, 25
        sub     x15, x6, x24
        sb      x17, 179(s0)
        addi    x26, x15, 742
        auipc   x13, 301162
        sub     x13, x13, tp
        xori    x13, x25, -200
        slli    x30, x5, 28
        addi    x27, x19, -2012
        mul     x0, x0, x25
        blt     x26, x15, .Lr70
        andi    x14, x28, 1488
.Lr70:
        slli    x16, x6, 2
        lw      x25, 200(s0)
        sltu    x25, x23, x30
        lw      x12, 200(s0)
        sw      x10, 252(s0)
        auipc   x0, 351648
        sub     x0, x0, tp
        slti    x12, x0, 1639
        or      x6, x22, x29
        andi    x15, x7, 1498
        divu    x15, x31, x20
        lw      x19, 152(s0)
        auipc   x28, 519325
        sub     x28, x28, tp
        lh      x16, 214(s0)
        andi    x16, x17, -441
        mul     x27, x29, x21
        bltu    x12, x28, .Lr71
        andi    x16, x15, -614
        remu    x29, x14, x10
        sw      x15, 92(s0)
.Lr71:
        srl     x21, x24, x29
        lh      x21, 178(s0)
        ori     x26, x20, 1581
        li      s1, 5
.Lr72:
        or      x16, x17, x28
        slti    x19, x15, -1210
        addi    s1, s1, -1
        bnez    s1, .Lr72
        blt     x20, x10, .Lr73
        rem     x20, x16, x13
.Lr73:
        jal     ra, random_leaf_2
        jal     ra, random_leaf_4
        jal     ra, random_leaf_3
        li      s1, 1
.Lr74:
        addi    x27, x13, -1384
        sub     x27, x22, x25
        lui     x10, 596130
        sw      x12, 100(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr74
        srl     x24, x25, x23
        srl     x0, x24, x28
        sh      x22, 82(s0)
        xori    x19, x0, -702
        sw      x26, 112(s0)
        sll     x27, x22, x25
        andi    x0, x28, 1510
        lb      x13, 161(s0)
        slli    x29, x7, 14
        slli    x15, x25, 7
        addi    x27, x0, 454
        li      s1, 4
.Lr75:
        sh      x12, 230(s0)
        lh      x16, 212(s0)
        sb      x24, 202(s0)
        sh      x12, 198(s0)
        sb      x26, 187(s0)
        andi    x28, x6, 1759
        addi    s1, s1, -1
        bnez    s1, .Lr75
        jal     ra, random_leaf_1
        andi    x0, x15, -1209
        slti    x10, x13, -1465
        sw      x19, 220(s0)
        addi    x20, x23, -1503
        andi    x7, x28, -1314
        sltiu   x29, x14, -341
        beq     x29, x15, .Lr76
        slti    x6, x15, -1996
.Lr76:
        li      s1, 5
.Lr77:
        xori    x21, x13, -761
        sw      x16, 128(s0)
        sra     x14, x31, x11
        addi    s1, s1, -1
        bnez    s1, .Lr77
        xori    x22, x13, -1103
        lw      x13, 24(s0)
        srl     x0, x17, x25
        or      x19, x0, x26
        mul     x5, x28, x30
        slt     x23, x15, x6
        srai    x21, x12, 5
        sltu    x31, x29, x24
        slt     x5, x7, x12
        mulh    x16, x7, x12
        slli    x29, x11, 30
        sub     x13, x5, x25
        add     x30, x15, x19
        slti    x25, x22, -1235
        lh      x26, 64(s0)
        sltiu   x0, x28, 1925
        sltu    x15, x25, x28
        lh      x27, 60(s0)
        sw      x14, 32(s0)
        xor     x13, x27, x7
        lui     x24, 95714
        xori    x7, x12, 1554
        andi    x5, x31, 733
        mulhsu  x11, x25, x27
        bne     x15, x30, .Lr78
.Lr78:
        li      s1, 1
.Lr79:
        rem     x7, x30, x17
        addi    s1, s1, -1
        bnez    s1, .Lr79
        li      s1, 2
.Lr80:
        sub     x25, x6, x5
        addi    s1, s1, -1
        bnez    s1, .Lr80
        and     x17, x20, x7
        xor     x16, x7, x13
        lhu     x27, 92(s0)
        lhu     x0, 84(s0)
        li      s1, 2
.Lr81:
        and     x20, x23, x17
        andi    x16, x15, 1847
        sb      x7, 74(s0)
        lhu     x20, 158(s0)
        lb      x26, 217(s0)
        mul     x23, x29, x0
        addi    s1, s1, -1
        bnez    s1, .Lr81
        li      s1, 4
.Lr82:
        sh      x14, 132(s0)
        sh      x10, 144(s0)
        sll     x28, x30, x31
        srl     x0, x30, x28
        lbu     x21, 230(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr82
        bltu    x6, x20, .Lr83
        sw      x23, 204(s0)
        sll     x29, x16, x13
        slli    x28, x17, 1
.Lr83:
        ori     x24, x0, -1179
        mulhu   x17, x25, x16
        lui     x30, 998963
        add     x14, x23, x12
        div     x12, x12, x13
        rem     x5, x30, x14
        mulh    x14, x15, x0
        rem     x12, x14, x16
        auipc   x31, 637828
        sub     x31, x31, tp
        sw      x17, 4(s0)
        lb      x5, 172(s0)
        lbu     x12, 111(s0)
        divu    x28, x28, x27
        div     x15, x26, x14
        sw      x0, 8(s0)
        and     x30, x5, x28
        sb      x31, 185(s0)
        bne     x30, x21, .Lr84
        xori    x29, x13, 1671
        addi    x27, x12, -2048
        srai    x28, x5, 16
.Lr84:
        bge     x23, x17, .Lr85
.Lr85:
        li      s1, 4
.Lr86:
        ori     x20, x12, -899
        slti    x25, x5, -1455
        sltu    x20, x12, x5
        auipc   x6, 518483
        sub     x6, x6, tp
        addi    s1, s1, -1
        bnez    s1, .Lr86
        lh      x22, 28(s0)
        addi    x7, x30, 814
        auipc   x6, 54235
        sub     x6, x6, tp
        sb      x17, 43(s0)
        lw      x26, 188(s0)
        divu    x7, x26, x11
        and     x30, x21, x27
        lui     x11, 531806
        lhu     x22, 100(s0)
        srl     x25, x11, x15
        auipc   x13, 887207
        sub     x13, x13, tp
        remu    x17, x6, x27
        lbu     x10, 59(s0)
        lw      x23, 188(s0)
        lui     x30, 143574
        addi    x19, x5, 1015
        sw      x11, 28(s0)
        rem     x19, x17, x15
        remu    x15, x26, x27
        bltu    x26, x23, .Lr87
        srl     x13, x30, x10
.Lr87:
        ori     x29, x23, 560
        ori     x22, x31, 759
        sh      x13, 200(s0)
        remu    x22, x25, x5
        mul     x13, x12, x21
        remu    x24, x6, x29
        addi    x28, x5, 997
        xor     x7, x27, x11
        sh      x10, 136(s0)
        lw      x31, 8(s0)
        sb      x30, 38(s0)
        divu    x20, x16, x13
        mulhu   x6, x25, x10
        xori    x14, x27, -1687
        auipc   x27, 49336
        sub     x27, x27, tp
        auipc   x0, 731495
        sub     x0, x0, tp
        srl     x25, x17, x25
        sll     x6, x10, x19
        auipc   x17, 501855
        sub     x17, x17, tp
        lui     x26, 249321
        srl     x16, x14, x16
        sh      x20, 220(s0)
        jal     ra, random_leaf_4
        li      s1, 5
.Lr88:
        srai    x24, x0, 26
        and     x24, x26, x30
        sll     x6, x7, x19
        lh      x6, 198(s0)
        ori     x29, x14, 1885
        div     x30, x13, x27
        addi    s1, s1, -1
        bnez    s1, .Lr88
        auipc   x31, 400953
        sub     x31, x31, tp
        sll     x10, x30, x29
        sub     x26, x13, x16
        blt     x0, x11, .Lr89
        sw      x22, 184(s0)
        srli    x10, x13, 17
        sltu    x17, x15, x5
.Lr89:
        jal     ra, random_leaf_3
        bgeu    x7, x13, .Lr90
.Lr90:
        sll     x27, x13, x22
        andi    x20, x6, 1904
        mulhu   x6, x19, x23
        sb      x0, 154(s0)
        slti    x16, x5, -518
        xor     x27, x6, x0
        add     x16, x0, x5
        sb      x11, 189(s0)
        bge     x27, x22, .Lr91
        sh      x6, 2(s0)
        sll     x5, x20, x29
.Lr91:
        bne     x11, x16, .Lr92
.Lr92:
        lui     x11, 885349
        lhu     x22, 172(s0)
        remu    x25, x11, x31
        srl     x27, x22, x0
        andi    x20, x10, -970
        add     x0, x10, x11
        sb      x13, 115(s0)
        srl     x5, x14, x23
        jal     ra, random_leaf_4
        li      s1, 2
.Lr93:
        ori     x31, x31, -1024
        xor     x28, x19, x12
        ori     x10, x0, -1761
        rem     x21, x23, x13
        andi    x19, x28, -778
        mul     x28, x30, x28
        addi    s1, s1, -1
        bnez    s1, .Lr93
        jal     ra, random_leaf_4
        blt     x25, x13, .Lr94
.Lr94:
        addi    x19, x15, 1639
        bgeu    x11, x29, .Lr95
        auipc   x11, 836641
        sub     x11, x11, tp
.Lr95:
        bgeu    x30, x25, .Lr96
        xori    x6, x16, 1519
        sll     x0, x24, x5
.Lr96:
        li      s1, 1
.Lr97:
        lh      x28, 92(s0)
        srl     x0, x19, x19
        sll     x12, x26, x16
        srl     x21, x21, x21
        sll     x5, x25, x7
        divu    x29, x10, x13
        addi    s1, s1, -1
        bnez    s1, .Lr97
        jal     ra, random_leaf_2
        mul     x28, x24, x27
        mulhu   x0, x24, x0
        lw      x6, 88(s0)
        lw      x16, 252(s0)
        beq     x5, x24, .Lr98
        lhu     x27, 142(s0)
.Lr98:
        lui     x15, 878401
        lbu     x16, 118(s0)
        lh      x15, 60(s0)
        ori     x15, x22, -814
        lbu     x7, 34(s0)
        lh      x12, 46(s0)
        li      s1, 1
.Lr99:
        sw      x0, 148(s0)
        mul     x10, x12, x5
        sub     x6, x23, x7
        sw      x26, 196(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr99
        li      s1, 1
.Lr100:
        addi    x20, x14, -1078
        sltu    x20, x25, x30
        sra     x16, x15, x22
        addi    s1, s1, -1
        bnez    s1, .Lr100
        divu    x22, x24, x17
        sltiu   x17, x11, -1232
        slli    x28, x14, 3
        andi    x5, x29, -1547
        mulhu   x11, x21, x27
        lb      x24, 248(s0)
        sb      x21, 159(s0)
        add     x25, x31, x10
        jal     ra, random_leaf_2
        li      s1, 2
.Lr101:
        andi    x7, x24, 1385
        sw      x5, 20(s0)
        sh      x10, 154(s0)
        slti    x22, x24, -1865
        addi    x23, x25, -1680
        sltiu   x10, x25, -138
        addi    s1, s1, -1
        bnez    s1, .Lr101
        sw      x30, 80(s0)
        sh      x11, 92(s0)
        ori     x17, x15, 1515
        auipc   x22, 207325
        sub     x22, x22, tp
        sh      x10, 182(s0)
        sra     x21, x17, x23
        sltiu   x28, x5, 1260
        sw      x10, 168(s0)
        srai    x6, x6, 11
        add     x26, x10, x24
        sw      x21, 76(s0)
        auipc   x23, 828944
        sub     x23, x23, tp
        slt     x12, x27, x6
        sb      x6, 72(s0)
        bgeu    x5, x28, .Lr102
        remu    x31, x7, x15
        sra     x16, x27, x29
.Lr102:
        li      s1, 5
.Lr103:
        add     x22, x14, x24
        lbu     x27, 102(s0)
        slt     x5, x12, x17
        lui     x20, 567600
        mulhsu  x28, x5, x0
        srai    x19, x20, 29
        addi    s1, s1, -1
        bnez    s1, .Lr103
        jal     ra, random_leaf_2
        srli    x19, x17, 27
        slti    x17, x12, 1270
        lui     x14, 113268
        auipc   x7, 261944
        sub     x7, x7, tp
        sw      x22, 136(s0)
        bne     x19, x16, .Lr104
.Lr104:
        sw      x12, 128(s0)
        slt     x23, x31, x21
        addi    x21, x28, 2045
        sw      x23, 0(s0)
        div     x21, x13, x10
        auipc   x15, 983133
        sub     x15, x15, tp
        lh      x12, 94(s0)
        lui     x12, 206426
        slli    x17, x7, 15
        slt     x10, x28, x23
        slti    x10, x17, -1131
        sltiu   x26, x13, 1699
        slti    x29, x6, 950
        lui     x11, 359591
        sltiu   x14, x16, -603
        sltiu   x5, x15, -723
        sh      x7, 0(s0)
        auipc   x23, 920506
        sub     x23, x23, tp
        ori     x23, x26, -595
        xori    x7, x17, 1077
        slli    x28, x7, 5
        bne     x25, x13, .Lr105
        sh      x20, 84(s0)
        sltiu   x30, x6, 283
        sra     x0, x11, x13
.Lr105:
        slli    x12, x20, 31
        beq     x14, x13, .Lr106
        rem     x7, x20, x5
        xori    x16, x20, -1397
        xori    x19, x20, -1144
.Lr106:
        li      s1, 2
.Lr107:
        xor     x5, x7, x22
        mulhsu  x21, x13, x27
        lui     x26, 426207
        srli    x0, x27, 7
        sh      x14, 132(s0)
        andi    x10, x6, -1029
        addi    s1, s1, -1
        bnez    s1, .Lr107
        mulhu   x24, x16, x30
        addi    x0, x7, 928
        sh      x10, 8(s0)
        sb      x0, 239(s0)
        sw      x25, 60(s0)
        sub     x0, x7, x22
        xori    x0, x29, -1078
        sra     x13, x15, x11
        blt     x7, x14, .Lr108
.Lr108:
        lb      x27, 7(s0)
        sh      x7, 68(s0)
        lbu     x14, 68(s0)
        lui     x12, 640473
        jal     ra, random_leaf_4
        li      s1, 3
.Lr109:
        addi    x22, x21, 211
        lbu     x10, 83(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr109
        jal     ra, random_leaf_3
        lh      x25, 38(s0)
        sw      x6, 196(s0)
        add     x14, x6, x29
        lb      x20, 218(s0)
        slt     x23, x19, x6
        auipc   x31, 768086
        sub     x31, x31, tp
        sll     x13, x19, x21
        srl     x6, x27, x27
        lb      x0, 113(s0)
        lbu     x21, 181(s0)
        sb      x23, 158(s0)
        srli    x11, x24, 2
        andi    x0, x6, -483
        or      x19, x12, x31
        add     x16, x27, x15
        sub     x17, x30, x11
        addi    x15, x24, -332
        sll     x23, x21, x26
        slti    x14, x24, -506
        lhu     x17, 226(s0)
        jal     ra, random_leaf_4
        and     x24, x16, x5
        blt     x6, x6, .Lr110
        lhu     x15, 22(s0)
        lui     x28, 1026935
        sh      x15, 146(s0)
.Lr110:
        xor     x15, x14, x12
        sh      x15, 180(s0)
        lh      x22, 106(s0)
        sb      x20, 242(s0)
        sra     x7, x0, x31
        sltiu   x17, x17, -611
        sw      x11, 248(s0)
        rem     x24, x17, x29
        beq     x27, x0, .Lr111
        sra     x17, x14, x21
.Lr111:
        srl     x19, x7, x23
        lh      x10, 186(s0)
        sll     x23, x0, x6
        auipc   x11, 436963
        sub     x11, x11, tp
        addi    x26, x13, -1355
        auipc   x0, 91385
        sub     x0, x0, tp
        andi    x10, x16, 398
        mulh    x7, x24, x10
        li      s1, 2
.Lr112:
        srai    x0, x7, 17
        or      x12, x17, x22
        addi    s1, s1, -1
        bnez    s1, .Lr112
        mulhu   x15, x15, x25
        sll     x24, x19, x0
        sltu    x30, x6, x15
        srli    x19, x24, 28
        sh      x28, 18(s0)
        sltiu   x10, x21, 755
        sll     x12, x23, x5
        bge     x14, x16, .Lr113
        sb      x13, 224(s0)
        lbu     x27, 144(s0)
.Lr113:
        jal     ra, random_leaf_4
        bltu    x31, x12, .Lr114
.Lr114:
        slli    x14, x19, 12
        mulhu   x24, x12, x10
        srl     x6, x5, x7
        li      s1, 1
.Lr115:
        sltu    x29, x25, x17
        slt     x0, x22, x28
        lui     x10, 12010
        sw      x29, 208(s0)
        lb      x17, 205(s0)
        or      x7, x30, x26
        addi    s1, s1, -1
        bnez    s1, .Lr115
        li      s1, 2
.Lr116:
        lbu     x17, 146(s0)
        slli    x15, x10, 7
        addi    s1, s1, -1
        bnez    s1, .Lr116
        blt     x27, x5, .Lr117
.Lr117:
        lui     x13, 449532
        rem     x17, x26, x12
        sw      x16, 136(s0)
        sb      x31, 84(s0)
        lhu     x28, 110(s0)
        auipc   x23, 144160
        sub     x23, x23, tp
        sltu    x13, x27, x27
        slli    x13, x7, 9
        sra     x17, x31, x5
        slt     x21, x13, x26
        srai    x19, x24, 14
        div     x28, x25, x30
        sw      x7, 236(s0)
        lb      x28, 4(s0)
        sw      x29, 124(s0)
        ori     x10, x11, -1064
        beq     x0, x11, .Lr118
        sub     x0, x29, x6
        xor     x25, x28, x6
        div     x27, x26, x28
.Lr118:
        mv      ra, s2
        li      a0, 1
        ret
random_leaf_1:
        rem     x17, x20, x11
        ret
random_leaf_2:
        rem     x24, x11, x24
        sltiu   x22, x11, -425
        lbu     x22, 232(s0)
        ori     x0, x20, 1815
        mul     x0, x20, x27
        ori     x22, x29, -1880
        ret
random_leaf_3:
        xor     x13, x29, x17
        lhu     x10, 38(s0)
        sh      x7, 102(s0)
        or      x30, x16, x7
        rem     x12, x25, x27
        ret
random_leaf_4:
        mulh    x15, x28, x21
        mulhu   x19, x28, x28
        auipc   x27, 72014
        sub     x27, x27, tp
        or      x23, x5, x17
        addi    x0, x26, 660
        or      x16, x12, x29
        ret
