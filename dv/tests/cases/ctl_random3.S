# ============================================================================
# ctl_random3.S  Random RV32IM program from seed 3, made by gen_ctl_random.py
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
        li      x5, 0x80000000
        li      x6, 0x80000000
        li      x7, 0x94b2b8fd
        li      x10, 0x00000000
        li      x11, 0x781f9c58
        li      x12, 0x00000001
        li      x13, 0x00000002
        li      x14, 0xd6225675
        li      x15, 0x65aa9c82
        li      x16, 0x268ecc45
        li      x17, 0x00000001
        li      x19, 0x85ef3430
        li      x20, 0x03e0a813
        li      x21, 0x10645d51
        li      x22, 0x80000000
        li      x23, 0xfffffffe
        li      x24, 0xfffffffe
        li      x25, 0x80000000
        li      x26, 0xe0f9e038
        li      x27, 0xc9c18070
        li      x28, 0x651c5253
        li      x29, 0x93b05a04
        li      x30, 0xef829c88
        li      x31, 0xffffffff
        sw      x10, 0(s0)
        sw      x6, 4(s0)
        sw      x11, 8(s0)
        sw      x23, 12(s0)
        sw      x13, 16(s0)
        sw      x15, 20(s0)
        sw      x29, 24(s0)
        sw      x21, 28(s0)
        sw      x28, 32(s0)
        sw      x16, 36(s0)
        sw      x21, 40(s0)
        sw      x24, 44(s0)
        sw      x20, 48(s0)
        sw      x26, 52(s0)
        sw      x19, 56(s0)
        sw      x25, 60(s0)
        sw      x26, 64(s0)
        sw      x21, 68(s0)
        sw      x26, 72(s0)
        sw      x14, 76(s0)
        sw      x17, 80(s0)
        sw      x29, 84(s0)
        sw      x5, 88(s0)
        sw      x15, 92(s0)
        sw      x27, 96(s0)
        sw      x29, 100(s0)
        sw      x30, 104(s0)
        sw      x12, 108(s0)
        sw      x30, 112(s0)
        sw      x17, 116(s0)
        sw      x25, 120(s0)
        sw      x26, 124(s0)
        sw      x26, 128(s0)
        sw      x10, 132(s0)
        sw      x30, 136(s0)
        sw      x28, 140(s0)
        sw      x13, 144(s0)
        sw      x28, 148(s0)
        sw      x26, 152(s0)
        sw      x15, 156(s0)
        sw      x16, 160(s0)
        sw      x10, 164(s0)
        sw      x7, 168(s0)
        sw      x23, 172(s0)
        sw      x28, 176(s0)
        sw      x23, 180(s0)
        sw      x7, 184(s0)
        sw      x19, 188(s0)
        sw      x7, 192(s0)
        sw      x21, 196(s0)
        sw      x11, 200(s0)
        sw      x5, 204(s0)
        sw      x16, 208(s0)
        sw      x21, 212(s0)
        sw      x21, 216(s0)
        sw      x10, 220(s0)
        sw      x6, 224(s0)
        sw      x27, 228(s0)
        sw      x27, 232(s0)
        sw      x6, 236(s0)
        sw      x20, 240(s0)
        sw      x30, 244(s0)
        sw      x26, 248(s0)
        sw      x17, 252(s0)
        blt     x6, x7, .Lr1
.Lr1:
        beq     x21, x15, .Lr2
        auipc   x19, 809905
        sub     x19, x19, tp
.Lr2:
        bltu    x10, x24, .Lr3
        sltiu   x16, x15, -1955
        sh      x26, 10(s0)
.Lr3:
        beq     x17, x29, .Lr4
        xor     x26, x29, x0
        div     x17, x12, x19
.Lr4:
        srli    x29, x16, 15
        slti    x10, x17, 1543
        sb      x13, 172(s0)
        lbu     x0, 61(s0)
        lw      x17, 92(s0)
        sw      x21, 176(s0)
        addi    x19, x16, 1337
        srli    x24, x30, 18
        bne     x26, x10, .Lr5
        lui     x13, 1008830
.Lr5:
        bne     x14, x24, .Lr6
        lui     x11, 737865
        add     x10, x15, x11
        addi    x15, x27, 1825
.Lr6:
        sb      x0, 63(s0)
        lw      x17, 248(s0)
        addi    x13, x21, 1066
        sb      x28, 191(s0)
        lb      x28, 220(s0)
        sltiu   x30, x5, -1462
        lbu     x19, 14(s0)
        sh      x10, 62(s0)
        sw      x31, 192(s0)
        sh      x20, 72(s0)
        add     x20, x5, x10
        li      s1, 4
.Lr7:
        sb      x26, 18(s0)
        ori     x31, x25, -570
        lbu     x30, 127(s0)
        lh      x25, 202(s0)
        and     x21, x12, x26
        remu    x28, x11, x23
        addi    s1, s1, -1
        bnez    s1, .Lr7
        jal     ra, random_leaf_4
        bne     x13, x24, .Lr8
        sw      x21, 148(s0)
        slti    x13, x15, -637
.Lr8:
        bne     x11, x30, .Lr9
        lw      x31, 12(s0)
        lui     x6, 145257
        sb      x11, 97(s0)
.Lr9:
        lb      x7, 160(s0)
        beq     x15, x16, .Lr10
.Lr10:
        srl     x23, x28, x23
        sltu    x7, x10, x24
        lui     x19, 556986
        lui     x26, 738528
        sll     x31, x28, x11
        lui     x10, 881092
        bgeu    x23, x12, .Lr11
.Lr11:
        sw      x15, 200(s0)
        xor     x23, x14, x24
        sh      x10, 34(s0)
        andi    x10, x13, 1156
        sw      x13, 72(s0)
        bne     x13, x19, .Lr12
        srai    x20, x26, 19
        sb      x5, 97(s0)
.Lr12:
        remu    x13, x13, x0
        add     x11, x7, x6
        xor     x25, x0, x17
        xor     x27, x6, x31
        jal     ra, random_leaf_2
        jal     ra, random_leaf_2
        sra     x0, x13, x20
        sra     x13, x16, x0
        lbu     x31, 233(s0)
        srli    x19, x14, 23
        sll     x0, x24, x5
        add     x6, x20, x21
        lhu     x5, 20(s0)
        sb      x13, 48(s0)
        sltiu   x10, x31, 1954
        srl     x28, x17, x29
        sb      x0, 53(s0)
        slt     x0, x28, x17
        li      s1, 4
.Lr13:
        sw      x27, 16(s0)
        divu    x12, x10, x25
        sltiu   x31, x20, -542
        addi    s1, s1, -1
        bnez    s1, .Lr13
        rem     x19, x12, x27
        lbu     x7, 11(s0)
        sb      x28, 163(s0)
        addi    x0, x31, -1458
        slti    x17, x10, -77
        auipc   x11, 437801
        sub     x11, x11, tp
        slti    x27, x25, -1400
        srai    x15, x22, 6
        sltiu   x19, x29, 1586
        li      s1, 2
.Lr14:
        divu    x7, x13, x7
        addi    s1, s1, -1
        bnez    s1, .Lr14
        slt     x6, x21, x15
        ori     x13, x31, 1382
        sh      x26, 208(s0)
        lb      x5, 94(s0)
        lw      x6, 28(s0)
        sll     x6, x31, x16
        lbu     x30, 78(s0)
        remu    x28, x12, x22
        div     x16, x22, x19
        sw      x0, 4(s0)
        xor     x0, x5, x22
        jal     ra, random_leaf_3
        jal     ra, random_leaf_1
        mulhu   x6, x10, x15
        mulhsu  x17, x0, x28
        sb      x21, 69(s0)
        srli    x15, x0, 3
        li      s1, 4
.Lr15:
        sltiu   x27, x19, -550
        sltu    x10, x19, x15
        auipc   x17, 962432
        sub     x17, x17, tp
        sb      x25, 162(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr15
        xori    x10, x7, 1620
        lui     x20, 449251
        sh      x6, 200(s0)
        srai    x13, x30, 7
        srli    x0, x30, 29
        mulhsu  x0, x12, x30
        mulhsu  x5, x6, x28
        slti    x11, x0, 1084
        li      s1, 4
.Lr16:
        sub     x10, x11, x27
        lh      x14, 72(s0)
        divu    x10, x17, x31
        srai    x21, x25, 29
        addi    s1, s1, -1
        bnez    s1, .Lr16
        li      s1, 2
.Lr17:
        slti    x16, x12, -1614
        srl     x12, x5, x10
        sw      x25, 140(s0)
        xor     x13, x24, x28
        sltiu   x31, x30, 161
        addi    s1, s1, -1
        bnez    s1, .Lr17
        lbu     x15, 144(s0)
        mul     x12, x24, x27
        divu    x16, x20, x7
        add     x10, x20, x19
        divu    x10, x11, x5
        or      x13, x16, x5
        lhu     x13, 186(s0)
        ori     x20, x11, -493
        sra     x21, x0, x5
        lh      x24, 70(s0)
        bltu    x29, x16, .Lr18
.Lr18:
        bgeu    x7, x31, .Lr19
        srl     x21, x10, x17
        lh      x7, 102(s0)
.Lr19:
        sb      x23, 43(s0)
        li      s1, 5
.Lr20:
        auipc   x24, 278701
        sub     x24, x24, tp
        mulhu   x17, x26, x31
        xori    x28, x13, -1068
        sb      x6, 161(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr20
        srli    x6, x19, 16
        and     x31, x14, x12
        rem     x29, x14, x24
        remu    x16, x6, x25
        srli    x14, x24, 30
        lhu     x11, 172(s0)
        xor     x16, x25, x22
        lb      x29, 155(s0)
        sh      x21, 148(s0)
        slti    x23, x12, 1110
        lbu     x23, 163(s0)
        remu    x21, x19, x6
        lbu     x25, 61(s0)
        sh      x15, 140(s0)
        sltu    x13, x23, x11
        sltiu   x24, x29, 763
        lbu     x22, 42(s0)
        sll     x11, x29, x24
        srli    x24, x26, 18
        slti    x6, x0, -974
        bne     x31, x15, .Lr21
.Lr21:
        bltu    x19, x12, .Lr22
        sh      x11, 218(s0)
.Lr22:
        addi    x11, x7, -1990
        slti    x30, x29, -2032
        sltiu   x5, x0, -1216
        slt     x0, x29, x28
        srl     x0, x12, x10
        addi    x27, x10, 729
        srl     x27, x31, x26
        srai    x22, x10, 9
        sub     x12, x24, x10
        mul     x21, x0, x0
        remu    x5, x0, x16
        addi    x16, x7, -1117
        lb      x24, 81(s0)
        sb      x29, 84(s0)
        rem     x7, x30, x20
        div     x23, x13, x28
        bge     x13, x27, .Lr23
.Lr23:
        bltu    x0, x20, .Lr24
        xori    x22, x21, 1483
.Lr24:
        li      s1, 3
.Lr25:
        lhu     x11, 138(s0)
        sra     x28, x10, x20
        mulhsu  x27, x20, x25
        lb      x24, 70(s0)
        lw      x16, 108(s0)
        sra     x11, x30, x21
        addi    s1, s1, -1
        bnez    s1, .Lr25
        sub     x26, x17, x13
        xor     x14, x17, x7
        andi    x13, x20, 394
        lbu     x7, 142(s0)
        lh      x13, 78(s0)
        sw      x15, 56(s0)
        lui     x16, 652522
        sltu    x20, x28, x14
        bltu    x5, x17, .Lr26
        xor     x0, x27, x21
        sll     x30, x12, x10
.Lr26:
        slli    x22, x19, 21
        mulh    x23, x16, x25
        xor     x15, x19, x14
        sb      x28, 194(s0)
        lhu     x29, 4(s0)
        addi    x10, x7, 250
        slt     x6, x6, x31
        mul     x16, x30, x13
        srli    x24, x23, 18
        ori     x17, x20, 557
        sltu    x12, x7, x20
        divu    x21, x10, x5
        or      x24, x27, x23
        mulh    x13, x16, x30
        sh      x15, 84(s0)
        bltu    x15, x0, .Lr27
        sb      x10, 232(s0)
.Lr27:
        sb      x23, 166(s0)
        lui     x16, 651612
        sh      x25, 122(s0)
        slli    x5, x23, 23
        bne     x24, x6, .Lr28
.Lr28:
        li      s1, 2
.Lr29:
        lh      x19, 126(s0)
        and     x30, x22, x5
        lui     x19, 854040
        lhu     x21, 126(s0)
        add     x21, x19, x31
        sh      x20, 118(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr29
        sltu    x31, x0, x23
        xori    x24, x22, 47
        sh      x28, 46(s0)
        srai    x19, x19, 24
        ori     x19, x16, 231
        lhu     x13, 108(s0)
        blt     x15, x28, .Lr30
.Lr30:
        jal     ra, random_leaf_1
        beq     x26, x6, .Lr31
        rem     x11, x12, x23
        add     x26, x23, x19
.Lr31:
        jal     ra, random_leaf_4
        li      s1, 5
.Lr32:
        srl     x21, x19, x26
        lbu     x22, 36(s0)
        lw      x26, 32(s0)
        add     x14, x28, x21
        addi    s1, s1, -1
        bnez    s1, .Lr32
        jal     ra, random_leaf_1
        sra     x25, x12, x24
        add     x20, x21, x10
        sub     x29, x13, x12
        sltu    x29, x14, x23
        lh      x28, 180(s0)
        andi    x10, x11, -316
        bge     x16, x14, .Lr33
        div     x28, x12, x24
        rem     x21, x0, x14
        lb      x0, 242(s0)
.Lr33:
        jal     ra, random_leaf_2
        addi    x10, x19, 891
        add     x5, x29, x23
        sw      x17, 196(s0)
        rem     x31, x26, x31
        sltu    x13, x24, x20
        sw      x13, 160(s0)
        andi    x30, x11, -2028
        remu    x31, x26, x31
        and     x20, x16, x27
        sb      x15, 197(s0)
        lbu     x30, 232(s0)
        div     x26, x23, x22
        srai    x29, x7, 2
        xori    x21, x11, 1639
        xor     x12, x10, x19
        slt     x28, x15, x5
        ori     x15, x5, 1845
        slti    x0, x16, 1253
        mulhu   x7, x10, x5
        slt     x6, x7, x23
        lui     x25, 928034
        srai    x7, x11, 29
        mulhu   x13, x7, x26
        lui     x12, 230046
        sb      x17, 175(s0)
        sb      x5, 88(s0)
        lhu     x16, 188(s0)
        andi    x10, x30, 84
        mulh    x16, x30, x19
        and     x12, x11, x6
        lui     x15, 660888
        blt     x24, x16, .Lr34
        addi    x14, x26, -927
        mulh    x17, x16, x31
.Lr34:
        jal     ra, random_leaf_1
        beq     x11, x12, .Lr35
        or      x6, x5, x24
        slti    x19, x0, -283
        slt     x0, x30, x23
.Lr35:
        sra     x25, x27, x27
        sltiu   x31, x22, -1334
        or      x22, x27, x26
        ori     x16, x16, 244
        remu    x14, x28, x14
        srl     x27, x29, x31
        mulh    x30, x6, x21
        sltu    x19, x16, x20
        and     x24, x0, x17
        slli    x10, x30, 8
        sw      x29, 96(s0)
        and     x26, x28, x19
        slti    x19, x28, 1382
        remu    x10, x5, x22
        sh      x22, 182(s0)
        sltiu   x10, x0, 1014
        div     x31, x5, x13
        divu    x26, x27, x20
        lhu     x24, 120(s0)
        jal     ra, random_leaf_2
        lhu     x11, 152(s0)
        remu    x28, x22, x6
        add     x5, x11, x29
        sh      x27, 218(s0)
        xor     x26, x14, x25
        sb      x7, 243(s0)
        divu    x7, x5, x17
        li      s1, 3
.Lr36:
        sll     x27, x31, x10
        srli    x26, x26, 12
        or      x24, x31, x20
        auipc   x30, 735304
        sub     x30, x30, tp
        addi    s1, s1, -1
        bnez    s1, .Lr36
        auipc   x13, 779930
        sub     x13, x13, tp
        sb      x10, 31(s0)
        andi    x26, x19, 1265
        lh      x27, 202(s0)
        lhu     x19, 50(s0)
        sra     x13, x10, x26
        addi    x27, x23, -1972
        li      s1, 2
.Lr37:
        lhu     x16, 76(s0)
        sb      x0, 135(s0)
        srai    x27, x31, 25
        lbu     x26, 23(s0)
        sub     x31, x23, x29
        lw      x6, 36(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr37
        andi    x20, x15, 917
        srli    x22, x15, 26
        lhu     x19, 48(s0)
        lbu     x15, 92(s0)
        lhu     x26, 124(s0)
        add     x28, x16, x24
        div     x13, x5, x13
        lh      x13, 250(s0)
        lbu     x24, 42(s0)
        auipc   x21, 376403
        sub     x21, x21, tp
        sh      x16, 38(s0)
        lb      x31, 20(s0)
        sh      x27, 230(s0)
        mulhsu  x5, x5, x7
        and     x7, x10, x14
        jal     ra, random_leaf_1
        li      s1, 1
.Lr38:
        auipc   x30, 512897
        sub     x30, x30, tp
        slti    x22, x12, -479
        sll     x10, x24, x30
        addi    s1, s1, -1
        bnez    s1, .Lr38
        li      s1, 2
.Lr39:
        sw      x0, 100(s0)
        lh      x14, 168(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr39
        divu    x25, x21, x29
        sh      x30, 98(s0)
        mulh    x7, x22, x10
        sltiu   x27, x13, 469
        li      s1, 5
.Lr40:
        sb      x28, 23(s0)
        sll     x19, x29, x28
        addi    s1, s1, -1
        bnez    s1, .Lr40
        lw      x21, 188(s0)
        sltiu   x17, x6, 1121
        sub     x22, x30, x6
        xor     x12, x16, x19
        sra     x17, x26, x6
        sw      x10, 232(s0)
        sw      x12, 208(s0)
        ori     x16, x10, 723
        auipc   x31, 610229
        sub     x31, x31, tp
        sh      x25, 132(s0)
        sltu    x25, x0, x30
        or      x29, x0, x23
        rem     x11, x30, x7
        sub     x14, x30, x25
        mulhsu  x0, x12, x16
        slti    x31, x10, -1519
        xori    x11, x25, -1677
        and     x30, x5, x5
        sh      x27, 224(s0)
        remu    x0, x20, x7
        xor     x15, x16, x23
        srli    x26, x30, 30
        mulhsu  x26, x16, x19
        sh      x19, 134(s0)
        or      x19, x27, x5
        sra     x14, x16, x5
        bne     x25, x24, .Lr41
        and     x28, x24, x5
.Lr41:
        beq     x14, x24, .Lr42
        auipc   x30, 244930
        sub     x30, x30, tp
        auipc   x12, 217427
        sub     x12, x12, tp
.Lr42:
        bge     x30, x21, .Lr43
.Lr43:
        bge     x0, x21, .Lr44
        lhu     x19, 204(s0)
        mul     x17, x19, x7
.Lr44:
        sltu    x19, x7, x22
        xori    x31, x15, -451
        add     x24, x15, x21
        or      x14, x25, x5
        slti    x16, x12, -1812
        lb      x28, 42(s0)
        sra     x0, x31, x23
        slt     x23, x16, x24
        remu    x26, x15, x22
        ori     x25, x22, 985
        sltiu   x13, x29, -537
        sltu    x19, x30, x14
        sb      x5, 141(s0)
        lw      x0, 144(s0)
        mulhsu  x7, x21, x30
        sub     x17, x13, x17
        lbu     x14, 216(s0)
        sh      x15, 100(s0)
        or      x31, x14, x6
        li      s1, 5
.Lr45:
        slt     x25, x7, x0
        lb      x24, 66(s0)
        lhu     x7, 28(s0)
        lhu     x15, 76(s0)
        auipc   x0, 227019
        sub     x0, x0, tp
        sltu    x29, x30, x13
        addi    s1, s1, -1
        bnez    s1, .Lr45
        sub     x27, x10, x30
        sltu    x6, x12, x14
        srl     x12, x29, x22
        sh      x29, 38(s0)
        sub     x21, x31, x10
        lhu     x7, 110(s0)
        srl     x0, x16, x7
        blt     x30, x22, .Lr46
        div     x26, x5, x10
        lh      x12, 174(s0)
        mul     x24, x11, x26
.Lr46:
        mulh    x12, x16, x11
        sb      x22, 73(s0)
        lb      x16, 167(s0)
        div     x10, x0, x20
        sll     x12, x13, x0
        mulhsu  x17, x26, x15
        rem     x20, x24, x16
        add     x11, x29, x16
        andi    x19, x21, 215
        srai    x0, x24, 8
        sra     x24, x6, x30
        li      s1, 4
.Lr47:
        rem     x21, x21, x29
        xori    x14, x25, -1076
        lhu     x28, 0(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr47
        bge     x30, x17, .Lr48
        sltu    x15, x10, x17
.Lr48:
        jal     ra, random_leaf_4
        srl     x26, x23, x31
        divu    x11, x26, x14
        add     x0, x15, x6
        lh      x14, 174(s0)
        sh      x16, 162(s0)
        rem     x5, x16, x0
        slli    x21, x14, 14
        sltiu   x16, x7, -1936
        xor     x14, x27, x6
        lui     x19, 499844
        div     x30, x14, x5
        slti    x17, x25, -1252
        li      s1, 5
.Lr49:
        sltu    x6, x0, x15
        sh      x29, 180(s0)
        sb      x25, 102(s0)
        remu    x14, x7, x30
        add     x10, x21, x17
        addi    s1, s1, -1
        bnez    s1, .Lr49
        bgeu    x29, x5, .Lr50
.Lr50:
        sh      x21, 236(s0)
        lbu     x10, 96(s0)
        sltu    x22, x21, x16
        lui     x17, 321628
        or      x5, x29, x29
        lh      x30, 152(s0)
        lhu     x27, 18(s0)
        sw      x10, 120(s0)
        beq     x14, x17, .Lr51
        remu    x7, x30, x17
        xor     x5, x17, x12
.Lr51:
        li      s1, 4
.Lr52:
        lh      x28, 240(s0)
        xori    x20, x5, -1839
        addi    s1, s1, -1
        bnez    s1, .Lr52
        jal     ra, random_leaf_2
        bge     x7, x7, .Lr53
.Lr53:
        li      s1, 2
.Lr54:
        sltu    x27, x21, x26
        sw      x21, 112(s0)
        add     x14, x14, x23
        addi    s1, s1, -1
        bnez    s1, .Lr54
        and     x14, x19, x11
        sltiu   x30, x13, -2029
        or      x21, x21, x0
        lb      x21, 76(s0)
        lw      x17, 128(s0)
        sltiu   x30, x7, -311
        slt     x14, x16, x27
        bgeu    x26, x25, .Lr55
        addi    x7, x13, 37
        sh      x30, 2(s0)
.Lr55:
        blt     x5, x20, .Lr56
.Lr56:
        lhu     x0, 236(s0)
        add     x11, x21, x21
        sb      x0, 199(s0)
        sub     x29, x16, x16
        li      s1, 4
.Lr57:
        srl     x25, x11, x21
        sltu    x20, x22, x17
        sll     x7, x23, x5
        xor     x16, x12, x23
        addi    s1, s1, -1
        bnez    s1, .Lr57
        bltu    x14, x28, .Lr58
        sw      x11, 0(s0)
        lhu     x14, 218(s0)
        srai    x10, x24, 7
.Lr58:
        lui     x19, 901749
        slti    x27, x30, 471
        sltiu   x16, x15, -1545
        sh      x0, 182(s0)
        mul     x25, x7, x10
        or      x20, x14, x12
        sh      x11, 248(s0)
        bge     x6, x25, .Lr59
.Lr59:
        mulh    x23, x20, x28
        li      s1, 4
.Lr60:
        remu    x10, x19, x7
        sub     x19, x24, x28
        slti    x14, x25, 570
        addi    s1, s1, -1
        bnez    s1, .Lr60
        lw      x17, 96(s0)
        sll     x12, x20, x13
        sltu    x6, x15, x27
        ori     x15, x0, 201
        auipc   x10, 1016990
        sub     x10, x10, tp
        lb      x5, 117(s0)
        andi    x31, x24, 756
        lui     x16, 470164
        srli    x20, x21, 14
        slti    x24, x27, -1337
        sub     x14, x0, x5
        sw      x20, 100(s0)
        sb      x31, 124(s0)
        sh      x19, 180(s0)
        lui     x17, 933183
        divu    x6, x27, x26
        sltu    x13, x17, x23
        ori     x0, x20, -1411
        or      x21, x24, x14
        rem     x14, x22, x16
        sb      x17, 47(s0)
        mulh    x30, x7, x10
        add     x6, x29, x20
        divu    x13, x24, x23
        slli    x12, x31, 21
        sh      x29, 88(s0)
        slli    x11, x19, 12
        li      s1, 2
.Lr61:
        sb      x27, 196(s0)
        or      x22, x11, x31
        xor     x28, x20, x6
        addi    s1, s1, -1
        bnez    s1, .Lr61
        bgeu    x10, x17, .Lr62
        lw      x29, 12(s0)
        lw      x14, 12(s0)
        ori     x24, x31, -1776
.Lr62:
        ori     x10, x20, -290
        slt     x31, x23, x17
        add     x0, x25, x29
        lbu     x22, 254(s0)
        lh      x19, 126(s0)
        sb      x13, 130(s0)
        lh      x26, 144(s0)
        sra     x22, x23, x15
        slti    x19, x20, 1587
        xor     x12, x30, x29
        slt     x12, x24, x6
        rem     x16, x14, x27
        sb      x17, 216(s0)
        divu    x28, x31, x31
        sw      x15, 176(s0)
        xor     x0, x12, x12
        sb      x17, 195(s0)
        divu    x28, x0, x15
        bge     x11, x25, .Lr63
.Lr63:
        jal     ra, random_leaf_1
        jal     ra, random_leaf_1
        lb      x0, 131(s0)
        slt     x25, x6, x23
        sra     x28, x19, x22
        lb      x20, 155(s0)
        lbu     x10, 216(s0)
        srl     x23, x26, x15
        lw      x31, 152(s0)
        bne     x15, x29, .Lr64
.Lr64:
        li      s1, 4
.Lr65:
        sltiu   x29, x17, 565
        sltu    x0, x30, x27
        sh      x29, 70(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr65
        mulhsu  x12, x0, x20
        mulhu   x12, x15, x19
        srli    x23, x16, 26
        auipc   x31, 685654
        sub     x31, x31, tp
        lhu     x7, 12(s0)
        lhu     x6, 176(s0)
        lhu     x21, 122(s0)
        sub     x19, x15, x30
        lui     x14, 370765
        slti    x0, x23, 1196
        lui     x5, 453222
        sh      x19, 78(s0)
        sll     x30, x0, x7
        li      s1, 2
.Lr66:
        auipc   x25, 203152
        sub     x25, x25, tp
        slt     x21, x16, x19
        addi    s1, s1, -1
        bnez    s1, .Lr66
        blt     x16, x5, .Lr67
        lhu     x28, 148(s0)
        mulhu   x26, x26, x22
.Lr67:
        jal     ra, random_leaf_4
        divu    x11, x6, x25
        mul     x30, x15, x27
        sltu    x22, x0, x6
        addi    x25, x12, -277
        add     x19, x12, x15
        auipc   x24, 619783
        sub     x24, x24, tp
        blt     x22, x20, .Lr68
        sll     x6, x12, x26
        sh      x6, 206(s0)
.Lr68:
        bgeu    x15, x7, .Lr69
        mulh    x12, x13, x13
.Lr69:
        beq     x21, x11, .Lr70
.Lr70:
        bge     x21, x16, .Lr71
        auipc   x28, 619396
        sub     x28, x28, tp
        and     x0, x22, x0
        lb      x15, 137(s0)
.Lr71:
        blt     x26, x15, .Lr72
        lbu     x0, 38(s0)
        add     x13, x30, x13
.Lr72:
        li      s1, 2
.Lr73:
        mul     x29, x20, x22
        sll     x0, x27, x28
        addi    s1, s1, -1
        bnez    s1, .Lr73
        mulh    x16, x7, x25
        sw      x11, 248(s0)
        jal     ra, random_leaf_3
        beq     x5, x12, .Lr74
        mulh    x24, x19, x5
        and     x22, x5, x10
        srl     x26, x23, x7
.Lr74:
        rem     x21, x17, x6
        remu    x21, x31, x28
        xor     x17, x20, x5
        lui     x22, 982415
        lw      x29, 204(s0)
        sw      x29, 68(s0)
        div     x12, x25, x19
        sltu    x7, x23, x31
        auipc   x10, 330510
        sub     x10, x10, tp
        srli    x30, x19, 29
        sltu    x30, x23, x23
        lw      x26, 212(s0)
        sll     x5, x10, x12
        sra     x10, x15, x6
        sw      x14, 28(s0)
        mulhsu  x15, x11, x11
        sw      x0, 156(s0)
        or      x24, x13, x0
        beq     x15, x24, .Lr75
        mulhu   x26, x0, x12
        or      x26, x28, x29
        lhu     x29, 192(s0)
.Lr75:
        jal     ra, random_leaf_1
        mulh    x0, x27, x21
        lbu     x25, 98(s0)
        auipc   x11, 612184
        sub     x11, x11, tp
        sh      x15, 152(s0)
        lui     x13, 74833
        li      s1, 1
.Lr76:
        lui     x28, 286492
        addi    s1, s1, -1
        bnez    s1, .Lr76
        lhu     x17, 48(s0)
        lb      x12, 69(s0)
        slli    x28, x22, 20
        auipc   x20, 104084
        sub     x20, x20, tp
        add     x6, x17, x6
        sb      x29, 171(s0)
        sub     x11, x6, x5
        or      x20, x12, x31
        lhu     x16, 116(s0)
        sh      x21, 248(s0)
        mulh    x22, x12, x31
        andi    x26, x15, 437
        sll     x13, x0, x10
        xor     x12, x23, x11
        jal     ra, random_leaf_3
        srl     x24, x23, x23
        sltiu   x31, x22, -1536
        xor     x12, x30, x30
        lh      x14, 106(s0)
        andi    x29, x12, -1872
        sh      x21, 158(s0)
        sw      x22, 136(s0)
        lhu     x25, 118(s0)
        mulhsu  x6, x29, x5
        sub     x25, x24, x26
        xor     x14, x7, x11
        lh      x24, 236(s0)
        auipc   x19, 16810
        sub     x19, x19, tp
        slti    x28, x10, 1319
        slli    x22, x25, 23
        jal     ra, random_leaf_2
        li      s1, 4
.Lr77:
        slt     x6, x11, x27
        addi    s1, s1, -1
        bnez    s1, .Lr77
        lb      x31, 55(s0)
        li      s1, 2
.Lr78:
        sb      x5, 185(s0)
        lui     x5, 945685
        sltu    x29, x31, x21
        slt     x30, x24, x21
        lw      x16, 176(s0)
        lh      x24, 90(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr78
        mulhsu  x22, x30, x21
        srli    x28, x0, 0
        lbu     x19, 35(s0)
        bgeu    x19, x26, .Lr79
        sb      x22, 221(s0)
        remu    x14, x31, x23
.Lr79:
        ori     x12, x21, -134
        sw      x25, 0(s0)
        sh      x24, 208(s0)
        lhu     x6, 176(s0)
        slti    x7, x22, -824
        srai    x6, x19, 5
        bge     x25, x23, .Lr80
        slt     x17, x24, x13
        lhu     x23, 84(s0)
.Lr80:
        sltiu   x25, x13, -139
        lw      x29, 228(s0)
        sll     x11, x22, x15
        sw      x16, 232(s0)
        and     x25, x23, x7
        xori    x11, x29, -349
        sw      x27, 48(s0)
        sb      x21, 186(s0)
        beq     x31, x30, .Lr81
        rem     x15, x23, x30
        sra     x0, x29, x5
.Lr81:
        li      s1, 4
.Lr82:
        addi    x21, x20, 400
        lh      x0, 238(s0)
        auipc   x11, 47681
        sub     x11, x11, tp
        slli    x0, x21, 24
        lbu     x21, 56(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr82
        sub     x11, x14, x15
        lhu     x12, 16(s0)
        xori    x16, x24, 2029
        sb      x12, 6(s0)
        srl     x11, x25, x5
        xori    x0, x13, -1708
        mulhsu  x31, x29, x21
        sltiu   x29, x27, -938
        remu    x5, x28, x0
        lb      x20, 67(s0)
        lh      x21, 52(s0)
        mulhsu  x10, x19, x17
        addi    x17, x13, -1525
        addi    x19, x25, 436
        ori     x19, x21, -141
        srli    x19, x6, 30
        jal     ra, random_leaf_2
        bge     x23, x24, .Lr83
        mulhu   x23, x6, x19
        div     x7, x7, x23
        ori     x5, x6, 847
.Lr83:
        lb      x26, 110(s0)
        mulhsu  x0, x30, x31
        srli    x0, x20, 10
        addi    x20, x14, -689
        divu    x0, x28, x22
        mul     x13, x25, x27
        lhu     x14, 124(s0)
        or      x11, x27, x22
        sub     x5, x27, x11
        li      s1, 3
.Lr84:
        xori    x5, x13, -1397
        and     x23, x19, x10
        ori     x25, x28, 1351
        slt     x10, x31, x29
        slt     x11, x26, x5
        mulhsu  x24, x20, x16
        addi    s1, s1, -1
        bnez    s1, .Lr84
        sb      x26, 153(s0)
        lb      x27, 41(s0)
        lui     x14, 493758
        sra     x31, x29, x28
        addi    x27, x7, -906
        srli    x23, x10, 31
        lh      x20, 48(s0)
        sw      x21, 12(s0)
        bne     x13, x17, .Lr85
.Lr85:
        beq     x23, x23, .Lr86
        ori     x31, x30, 1515
        lbu     x16, 163(s0)
.Lr86:
        slt     x30, x10, x15
        lh      x11, 70(s0)
        andi    x11, x7, 743
        srai    x22, x19, 26
        remu    x27, x21, x19
        sb      x27, 187(s0)
        div     x24, x22, x15
        jal     ra, random_leaf_1
        lh      x26, 132(s0)
        jal     ra, random_leaf_4
        mulh    x14, x6, x27
        xori    x20, x24, 843
        mulh    x12, x5, x5
        sh      x16, 136(s0)
        sw      x22, 36(s0)
        sb      x14, 215(s0)
        slt     x20, x20, x23
        ori     x26, x14, -398
        jal     ra, random_leaf_3
        addi    x24, x21, 1385
        sw      x0, 208(s0)
        lw      x5, 16(s0)
        sw      x10, 144(s0)
        lhu     x29, 234(s0)
        sb      x16, 150(s0)
        sltiu   x10, x21, -1037
        sh      x13, 152(s0)
        mulh    x23, x0, x25
        xor     x13, x10, x28
        lui     x23, 97179
        sb      x21, 53(s0)
        slti    x26, x22, -1154
        sltu    x14, x27, x29
        bge     x25, x12, .Lr87
        xor     x7, x25, x10
        lh      x14, 4(s0)
.Lr87:
        sltiu   x10, x23, -550
        sb      x14, 0(s0)
        remu    x10, x23, x16
        addi    x13, x24, -467
        auipc   x21, 980352
        sub     x21, x21, tp
        mulh    x24, x14, x14
        div     x20, x23, x13
        slt     x0, x27, x26
        lb      x10, 242(s0)
        auipc   x28, 242457
        sub     x28, x28, tp
        and     x20, x24, x6
        lui     x19, 339098
        li      s1, 2
.Lr88:
        and     x17, x26, x21
        sb      x0, 51(s0)
        sw      x6, 212(s0)
        slt     x12, x15, x14
        lw      x28, 84(s0)
        add     x22, x16, x19
        addi    s1, s1, -1
        bnez    s1, .Lr88
        slt     x19, x27, x0
        remu    x14, x20, x12
        xor     x13, x28, x28
        rem     x13, x31, x19
        sw      x19, 220(s0)
        addi    x17, x19, 2006
        sb      x6, 191(s0)
        sw      x28, 252(s0)
        sltiu   x23, x25, 1690
        srai    x6, x24, 13
        sh      x16, 140(s0)
        sw      x29, 40(s0)
        lbu     x13, 91(s0)
        ori     x13, x14, -148
        addi    x23, x22, 851
        bne     x19, x10, .Lr89
        mul     x17, x10, x26
        xori    x6, x6, -1058
        auipc   x14, 291088
        sub     x14, x14, tp
.Lr89:
        jal     ra, random_leaf_2
        srai    x28, x22, 2
        ori     x30, x10, -327
        sw      x14, 200(s0)
        lw      x17, 12(s0)
        mulhu   x7, x30, x6
        and     x5, x26, x22
        slt     x21, x28, x27
        mulhu   x24, x12, x28
        lhu     x23, 130(s0)
        add     x29, x0, x11
        andi    x15, x5, 1441
        bltu    x0, x19, .Lr90
        slt     x20, x28, x22
        lw      x24, 228(s0)
.Lr90:
        slti    x11, x16, 924
        lhu     x23, 220(s0)
        lw      x10, 60(s0)
        sw      x24, 56(s0)
        lb      x23, 20(s0)
        addi    x11, x19, -702
        auipc   x10, 1035411
        sub     x10, x10, tp
        mulhu   x15, x21, x10
        li      s1, 3
.Lr91:
        sltu    x20, x14, x20
        sra     x12, x10, x16
        xor     x14, x20, x13
        srai    x13, x11, 11
        addi    s1, s1, -1
        bnez    s1, .Lr91
        jal     ra, random_leaf_3
        beq     x12, x31, .Lr92
.Lr92:
        srai    x5, x31, 3
        slt     x14, x20, x24
        bne     x25, x13, .Lr93
        sra     x6, x31, x20
.Lr93:
        sb      x16, 151(s0)
        andi    x7, x20, 1376
        sb      x0, 140(s0)
        srl     x19, x12, x22
        slti    x27, x17, -177
        div     x22, x14, x20
        slli    x6, x29, 22
        mulh    x7, x30, x10
        jal     ra, random_leaf_4
        lbu     x17, 54(s0)
        slti    x5, x13, 1354
        remu    x28, x5, x12
        rem     x17, x31, x28
        srai    x19, x25, 5
        or      x15, x16, x5
        jal     ra, random_leaf_3
        bge     x16, x31, .Lr94
.Lr94:
        li      s1, 1
.Lr95:
        sll     x13, x22, x27
        lh      x21, 108(s0)
        sw      x16, 248(s0)
        slli    x28, x13, 14
        sb      x17, 84(s0)
        lw      x20, 156(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr95
        slt     x11, x19, x6
        srl     x16, x26, x12
        ori     x23, x22, -1173
        sb      x29, 238(s0)
        li      s1, 4
.Lr96:
        srl     x16, x20, x15
        srl     x30, x5, x27
        srli    x30, x5, 0
        addi    s1, s1, -1
        bnez    s1, .Lr96
        li      s1, 2
.Lr97:
        srai    x13, x12, 22
        sll     x24, x10, x17
        sra     x15, x23, x7
        lui     x27, 913253
        sw      x13, 168(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr97
        jal     ra, random_leaf_3
        ori     x5, x14, 1703
        sw      x29, 228(s0)
        sra     x30, x10, x17
        andi    x29, x15, -688
        xori    x6, x7, -112
        sw      x13, 244(s0)
        mul     x27, x31, x15
        jal     ra, random_leaf_3
        lhu     x20, 180(s0)
        lb      x21, 207(s0)
        andi    x14, x14, 1406
        divu    x31, x15, x26
        sb      x21, 32(s0)
        jal     ra, random_leaf_1
        jal     ra, random_leaf_4
        divu    x23, x22, x26
        sub     x0, x25, x7
        ori     x12, x13, -636
        lb      x14, 224(s0)
        sh      x6, 234(s0)
        xor     x16, x29, x13
        jal     ra, random_leaf_3
        li      s1, 4
.Lr98:
        add     x30, x10, x29
        srai    x26, x12, 13
        slti    x0, x16, 204
        mulh    x5, x19, x6
        addi    s1, s1, -1
        bnez    s1, .Lr98
        auipc   x23, 860235
        sub     x23, x23, tp
        andi    x31, x11, -1676
        sub     x22, x27, x13
        srli    x22, x30, 25
        lhu     x30, 84(s0)
        lw      x0, 192(s0)
        sh      x6, 118(s0)
        ori     x7, x19, -1365
        mulhsu  x28, x7, x28
        mulhu   x19, x13, x17
        sw      x26, 40(s0)
        bne     x14, x11, .Lr99
        lhu     x16, 74(s0)
        sw      x12, 252(s0)
.Lr99:
        srai    x16, x19, 28
        addi    x11, x19, 933
        sb      x30, 71(s0)
        sb      x6, 121(s0)
        li      s1, 2
.Lr100:
        or      x28, x27, x26
        remu    x5, x14, x23
        lui     x27, 672724
        slli    x20, x16, 4
        lw      x14, 200(s0)
        sltiu   x0, x30, -1989
        addi    s1, s1, -1
        bnez    s1, .Lr100
        jal     ra, random_leaf_2
        jal     ra, random_leaf_4
        sb      x20, 16(s0)
        auipc   x26, 317820
        sub     x26, x26, tp
        rem     x10, x13, x5
        srl     x16, x25, x30
        add     x28, x13, x12
        lh      x30, 48(s0)
        sw      x19, 124(s0)
        lb      x17, 55(s0)
        srai    x15, x29, 7
        xori    x0, x14, 739
        lh      x11, 230(s0)
        sltu    x13, x28, x24
        sra     x21, x7, x30
        slli    x6, x19, 22
        srl     x10, x30, x6
        divu    x25, x21, x19
        addi    x5, x23, 1273
        sltu    x10, x23, x0
        divu    x22, x21, x10
        sltiu   x23, x24, 845
        auipc   x21, 379630
        sub     x21, x21, tp
        lui     x30, 70389
        srl     x5, x20, x15
        ori     x27, x22, -309
        srai    x5, x29, 28
        bge     x17, x12, .Lr101
        ori     x19, x24, -1189
.Lr101:
        lbu     x25, 216(s0)
        or      x6, x7, x23
        addi    x16, x23, 1167
        slli    x17, x10, 1
        sltiu   x0, x16, -1184
        slti    x0, x23, 111
        srai    x20, x15, 9
        auipc   x31, 352212
        sub     x31, x31, tp
        addi    x25, x17, 1043
        sw      x24, 44(s0)
        xori    x28, x25, 1035
        auipc   x24, 484527
        sub     x24, x24, tp
        ori     x30, x22, -1335
        srai    x10, x23, 24
        mulh    x5, x0, x23
        slt     x30, x21, x23
        auipc   x17, 794178
        sub     x17, x17, tp
        bne     x6, x5, .Lr102
        sh      x21, 236(s0)
        sub     x14, x17, x14
.Lr102:
        xor     x29, x13, x11
        sh      x14, 68(s0)
        lw      x13, 96(s0)
        sltu    x21, x26, x0
        slli    x17, x27, 16
        mulhsu  x23, x19, x30
        sra     x0, x25, x22
        lui     x30, 563625
        lb      x16, 254(s0)
        sll     x11, x20, x27
        bne     x12, x5, .Lr103
        lbu     x0, 158(s0)
        lb      x30, 179(s0)
        sltiu   x15, x19, -907
.Lr103:
        auipc   x6, 705077
        sub     x6, x6, tp
        auipc   x5, 368517
        sub     x5, x5, tp
        sub     x0, x25, x20
        xor     x12, x28, x14
        bgeu    x12, x17, .Lr104
        and     x29, x20, x17
        or      x24, x17, x19
.Lr104:
        li      s1, 1
.Lr105:
        sw      x21, 12(s0)
        mul     x22, x21, x21
        sra     x19, x11, x14
        sh      x16, 52(s0)
        slti    x21, x12, 991
        sra     x12, x20, x14
        addi    s1, s1, -1
        bnez    s1, .Lr105
        divu    x16, x11, x29
        or      x23, x23, x5
        rem     x7, x6, x12
        ori     x31, x0, -1361
        lw      x16, 8(s0)
        xori    x11, x23, 1259
        mul     x23, x16, x27
        add     x26, x5, x6
        blt     x21, x22, .Lr106
.Lr106:
        jal     ra, random_leaf_4
        beq     x27, x14, .Lr107
        ori     x5, x15, -270
.Lr107:
        sltiu   x26, x27, -1786
        lhu     x31, 98(s0)
        lhu     x5, 222(s0)
        div     x0, x7, x27
        sll     x7, x29, x25
        slt     x19, x17, x13
        lui     x13, 558679
        xor     x22, x22, x19
        add     x30, x21, x30
        sb      x12, 74(s0)
        li      s1, 2
.Lr108:
        sub     x29, x13, x7
        sltiu   x21, x13, 336
        mulhu   x5, x15, x14
        slli    x0, x28, 12
        addi    s1, s1, -1
        bnez    s1, .Lr108
        sltu    x31, x15, x17
        srai    x29, x17, 30
        slti    x22, x29, 476
        mulh    x12, x14, x7
        sra     x0, x26, x7
        mulh    x12, x17, x7
        sh      x0, 62(s0)
        rem     x30, x10, x7
        divu    x29, x19, x27
        srai    x19, x15, 11
        divu    x11, x21, x26
        mv      ra, s2
        li      a0, 1
        ret
random_leaf_1:
        sll     x14, x13, x25
        sra     x13, x20, x16
        ret
random_leaf_2:
        and     x25, x17, x28
        andi    x17, x25, -1153
        lh      x17, 26(s0)
        lw      x17, 96(s0)
        xori    x14, x21, -160
        ret
random_leaf_3:
        mulhsu  x30, x26, x10
        sub     x28, x25, x5
        ret
random_leaf_4:
        sra     x13, x17, x22
        xor     x31, x25, x6
        sw      x10, 140(s0)
        xori    x5, x30, 1515
        lw      x27, 140(s0)
        mul     x11, x24, x28
        ret
