# ============================================================================
# ctl_random1.S  Random RV32IM program from seed 1, made by gen_ctl_random.py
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
        li      x5, 0xfffffffe
        li      x6, 0x1027c4d1
        li      x7, 0x7fffffff
        li      x10, 0x78e51061
        li      x11, 0xc9e9c616
        li      x12, 0x7fffffff
        li      x13, 0xfffffffe
        li      x14, 0x9b810e76
        li      x15, 0x008a05a6
        li      x16, 0x442e3d43
        li      x17, 0x3a902931
        li      x19, 0x1a2b8f1f
        li      x20, 0x07d4bedc
        li      x21, 0x00000002
        li      x22, 0xf06c144a
        li      x23, 0xafbd67f9
        li      x24, 0x7fffffff
        li      x25, 0x8712b8bc
        li      x26, 0x7fffffff
        li      x27, 0x8d88348a
        li      x28, 0x00000001
        li      x29, 0xc2cd789a
        li      x30, 0x4a2f20aa
        li      x31, 0x6a8ac4ba
        sw      x25, 0(s0)
        sw      x28, 4(s0)
        sw      x10, 8(s0)
        sw      x12, 12(s0)
        sw      x28, 16(s0)
        sw      x31, 20(s0)
        sw      x16, 24(s0)
        sw      x10, 28(s0)
        sw      x31, 32(s0)
        sw      x17, 36(s0)
        sw      x31, 40(s0)
        sw      x30, 44(s0)
        sw      x24, 48(s0)
        sw      x21, 52(s0)
        sw      x24, 56(s0)
        sw      x29, 60(s0)
        sw      x13, 64(s0)
        sw      x16, 68(s0)
        sw      x16, 72(s0)
        sw      x26, 76(s0)
        sw      x23, 80(s0)
        sw      x24, 84(s0)
        sw      x20, 88(s0)
        sw      x26, 92(s0)
        sw      x6, 96(s0)
        sw      x23, 100(s0)
        sw      x14, 104(s0)
        sw      x31, 108(s0)
        sw      x20, 112(s0)
        sw      x21, 116(s0)
        sw      x29, 120(s0)
        sw      x12, 124(s0)
        sw      x19, 128(s0)
        sw      x25, 132(s0)
        sw      x30, 136(s0)
        sw      x29, 140(s0)
        sw      x31, 144(s0)
        sw      x19, 148(s0)
        sw      x7, 152(s0)
        sw      x22, 156(s0)
        sw      x29, 160(s0)
        sw      x24, 164(s0)
        sw      x10, 168(s0)
        sw      x12, 172(s0)
        sw      x24, 176(s0)
        sw      x20, 180(s0)
        sw      x19, 184(s0)
        sw      x23, 188(s0)
        sw      x31, 192(s0)
        sw      x5, 196(s0)
        sw      x23, 200(s0)
        sw      x6, 204(s0)
        sw      x16, 208(s0)
        sw      x30, 212(s0)
        sw      x27, 216(s0)
        sw      x26, 220(s0)
        sw      x26, 224(s0)
        sw      x20, 228(s0)
        sw      x28, 232(s0)
        sw      x12, 236(s0)
        sw      x12, 240(s0)
        sw      x24, 244(s0)
        sw      x14, 248(s0)
        sw      x5, 252(s0)
        li      s1, 5
.Lr1:
        mul     x26, x15, x27
        slli    x31, x11, 27
        lh      x21, 102(s0)
        mul     x25, x27, x27
        sw      x25, 92(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr1
        li      s1, 3
.Lr2:
        sb      x15, 8(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr2
        lh      x15, 34(s0)
        sub     x30, x30, x23
        xori    x15, x24, -1878
        rem     x0, x22, x29
        srl     x30, x14, x5
        slli    x21, x16, 19
        add     x16, x21, x11
        srai    x13, x26, 2
        srl     x29, x26, x10
        ori     x16, x0, -941
        or      x20, x19, x29
        auipc   x31, 446626
        sub     x31, x31, tp
        and     x15, x17, x14
        sh      x10, 68(s0)
        rem     x11, x17, x26
        xori    x15, x16, 222
        slt     x27, x7, x6
        div     x12, x10, x20
        sltiu   x13, x6, 575
        and     x17, x22, x13
        sw      x15, 240(s0)
        sub     x19, x15, x22
        ori     x20, x6, 432
        slt     x27, x14, x0
        sra     x28, x0, x19
        slli    x17, x29, 20
        addi    x27, x13, 541
        sw      x21, 104(s0)
        srl     x14, x7, x22
        bltu    x25, x20, .Lr3
        mulhsu  x21, x5, x19
        slt     x15, x20, x7
.Lr3:
        divu    x22, x28, x14
        div     x21, x27, x28
        lb      x13, 188(s0)
        lhu     x27, 42(s0)
        sb      x13, 79(s0)
        sb      x30, 253(s0)
        div     x25, x6, x7
        sub     x11, x27, x29
        lhu     x17, 202(s0)
        andi    x13, x27, 372
        mulhu   x13, x26, x0
        lh      x15, 74(s0)
        lbu     x10, 182(s0)
        sh      x10, 104(s0)
        lw      x29, 4(s0)
        sb      x26, 38(s0)
        lh      x0, 164(s0)
        rem     x31, x23, x20
        slt     x27, x31, x24
        lw      x30, 208(s0)
        lbu     x24, 230(s0)
        mulh    x26, x20, x27
        slti    x28, x5, 1206
        sb      x15, 5(s0)
        lw      x15, 152(s0)
        add     x26, x19, x22
        slti    x7, x30, -347
        or      x30, x24, x22
        slt     x31, x25, x27
        mulhu   x15, x17, x15
        lw      x21, 204(s0)
        lh      x31, 96(s0)
        auipc   x31, 290706
        sub     x31, x31, tp
        li      s1, 4
.Lr4:
        rem     x13, x16, x14
        lui     x6, 454154
        div     x31, x27, x29
        addi    s1, s1, -1
        bnez    s1, .Lr4
        remu    x20, x14, x16
        mulh    x15, x26, x13
        xori    x17, x26, -737
        li      s1, 2
.Lr5:
        sltu    x6, x15, x22
        addi    s1, s1, -1
        bnez    s1, .Lr5
        jal     ra, random_leaf_1
        bltu    x6, x10, .Lr6
        xor     x31, x13, x20
        auipc   x14, 367581
        sub     x14, x14, tp
        slti    x24, x19, 1426
.Lr6:
        jal     ra, random_leaf_1
        bgeu    x7, x10, .Lr7
        sra     x6, x7, x24
.Lr7:
        beq     x6, x6, .Lr8
        srli    x22, x0, 20
        sub     x31, x31, x20
        lhu     x13, 124(s0)
.Lr8:
        mul     x23, x28, x24
        sh      x20, 80(s0)
        or      x26, x16, x28
        sub     x17, x24, x24
        lui     x17, 952405
        sh      x6, 40(s0)
        auipc   x30, 776228
        sub     x30, x30, tp
        mulhu   x25, x5, x29
        lui     x21, 557274
        lb      x13, 40(s0)
        slt     x5, x23, x16
        sb      x19, 217(s0)
        lui     x31, 798420
        remu    x24, x26, x19
        andi    x16, x31, 266
        div     x24, x28, x22
        mul     x12, x5, x31
        mul     x29, x0, x7
        remu    x19, x23, x20
        li      s1, 4
.Lr9:
        srl     x15, x11, x16
        mulhu   x30, x17, x23
        lhu     x11, 216(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr9
        sll     x23, x10, x31
        lw      x25, 24(s0)
        sub     x10, x29, x29
        jal     ra, random_leaf_3
        sb      x22, 199(s0)
        lhu     x27, 54(s0)
        lw      x25, 128(s0)
        mulh    x25, x27, x23
        auipc   x30, 211306
        sub     x30, x30, tp
        and     x21, x15, x25
        lw      x15, 76(s0)
        slti    x13, x27, -564
        sh      x17, 76(s0)
        bne     x13, x23, .Lr10
        add     x15, x28, x30
        sltiu   x13, x29, -2014
        sw      x14, 112(s0)
.Lr10:
        andi    x10, x11, -1712
        add     x16, x15, x19
        lui     x31, 573850
        srai    x10, x28, 17
        sltiu   x24, x21, -251
        div     x24, x14, x21
        blt     x24, x11, .Lr11
        sb      x31, 185(s0)
        slti    x22, x11, -277
        srli    x19, x12, 25
.Lr11:
        slti    x27, x25, 1060
        sb      x0, 235(s0)
        xori    x19, x27, -1742
        bgeu    x0, x0, .Lr12
.Lr12:
        bltu    x19, x26, .Lr13
        sb      x19, 122(s0)
        lb      x31, 160(s0)
.Lr13:
        mulhsu  x17, x30, x27
        lhu     x10, 174(s0)
        lbu     x12, 196(s0)
        xor     x29, x29, x23
        xori    x13, x20, 134
        lhu     x5, 212(s0)
        lui     x20, 221742
        jal     ra, random_leaf_1
        mulhsu  x0, x21, x29
        or      x25, x12, x5
        and     x0, x13, x30
        mulh    x22, x28, x0
        bgeu    x6, x14, .Lr14
.Lr14:
        andi    x11, x30, 1627
        sw      x30, 84(s0)
        and     x19, x15, x12
        remu    x15, x19, x26
        auipc   x14, 900133
        sub     x14, x14, tp
        bne     x25, x30, .Lr15
        lui     x29, 288263
.Lr15:
        bne     x25, x14, .Lr16
        sll     x20, x12, x30
        mulh    x16, x22, x0
        andi    x6, x17, -1202
.Lr16:
        or      x24, x30, x20
        xori    x5, x13, 1900
        slt     x0, x29, x24
        sw      x23, 212(s0)
        slli    x25, x0, 25
        sh      x29, 124(s0)
        sh      x27, 96(s0)
        bltu    x19, x19, .Lr17
.Lr17:
        srai    x11, x16, 4
        jal     ra, random_leaf_4
        sw      x19, 152(s0)
        lui     x23, 665448
        sw      x27, 140(s0)
        sh      x5, 200(s0)
        or      x5, x17, x19
        mul     x28, x25, x24
        sh      x26, 108(s0)
        srai    x19, x15, 4
        lh      x26, 202(s0)
        li      s1, 1
.Lr18:
        sh      x16, 210(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr18
        bgeu    x13, x31, .Lr19
        div     x13, x7, x17
        lhu     x6, 186(s0)
        or      x25, x0, x29
.Lr19:
        sltiu   x24, x15, 1688
        auipc   x14, 1024965
        sub     x14, x14, tp
        add     x5, x7, x12
        lhu     x24, 146(s0)
        lw      x27, 92(s0)
        lui     x23, 219714
        andi    x21, x26, 1394
        remu    x27, x25, x23
        sltu    x24, x20, x15
        slti    x0, x19, 1851
        sw      x21, 72(s0)
        addi    x0, x31, 610
        andi    x6, x7, -1506
        sb      x30, 13(s0)
        xori    x31, x19, 1732
        sb      x27, 208(s0)
        sltu    x30, x13, x31
        sb      x12, 157(s0)
        beq     x21, x24, .Lr20
        sltiu   x16, x29, -1340
        srl     x27, x31, x15
        sub     x24, x12, x6
.Lr20:
        addi    x0, x6, -1976
        bge     x16, x24, .Lr21
        lhu     x25, 30(s0)
        lh      x26, 208(s0)
.Lr21:
        lbu     x10, 155(s0)
        sltu    x7, x11, x31
        jal     ra, random_leaf_1
        bge     x14, x10, .Lr22
.Lr22:
        andi    x16, x24, -1784
        sh      x29, 178(s0)
        li      s1, 4
.Lr23:
        mulhu   x23, x12, x10
        xori    x25, x17, 1690
        sltu    x24, x0, x12
        slli    x11, x28, 5
        lh      x23, 160(s0)
        mulhsu  x22, x11, x7
        addi    s1, s1, -1
        bnez    s1, .Lr23
        sb      x19, 182(s0)
        blt     x24, x29, .Lr24
        add     x6, x27, x13
        srai    x20, x6, 0
.Lr24:
        rem     x12, x16, x24
        lw      x19, 240(s0)
        slli    x14, x11, 31
        lbu     x28, 108(s0)
        bltu    x26, x29, .Lr25
.Lr25:
        lui     x23, 668648
        lui     x16, 871461
        lh      x17, 8(s0)
        sll     x16, x21, x16
        and     x27, x19, x31
        or      x12, x19, x19
        sb      x11, 202(s0)
        sb      x14, 19(s0)
        remu    x30, x24, x26
        divu    x31, x26, x6
        li      s1, 4
.Lr26:
        xori    x7, x19, -1679
        sb      x26, 251(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr26
        sll     x20, x10, x11
        sw      x30, 156(s0)
        mulhu   x12, x24, x26
        or      x0, x10, x30
        bltu    x22, x22, .Lr27
        lb      x11, 49(s0)
        sra     x26, x0, x26
.Lr27:
        sb      x5, 139(s0)
        addi    x25, x17, 1133
        rem     x22, x10, x25
        sh      x19, 76(s0)
        sb      x28, 110(s0)
        li      s1, 1
.Lr28:
        sra     x19, x15, x20
        lh      x16, 198(s0)
        remu    x22, x10, x17
        sw      x17, 172(s0)
        slti    x30, x25, -409
        sb      x6, 164(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr28
        mulhu   x29, x13, x16
        slt     x19, x27, x14
        addi    x30, x10, 1293
        lbu     x21, 174(s0)
        srai    x24, x13, 10
        lhu     x17, 66(s0)
        slti    x27, x19, 2023
        xor     x11, x26, x13
        blt     x19, x20, .Lr29
        mul     x14, x5, x16
        mulh    x10, x10, x17
        lui     x30, 779011
.Lr29:
        bge     x19, x13, .Lr30
        and     x0, x22, x22
.Lr30:
        sb      x15, 22(s0)
        srai    x29, x21, 3
        sub     x19, x19, x14
        lbu     x0, 147(s0)
        mulh    x26, x23, x24
        srai    x20, x25, 24
        sub     x30, x10, x13
        ori     x0, x14, -1542
        xori    x6, x5, 1539
        lui     x23, 918485
        andi    x24, x20, 1341
        sh      x14, 244(s0)
        lb      x16, 184(s0)
        sh      x11, 70(s0)
        jal     ra, random_leaf_1
        sra     x25, x15, x7
        andi    x24, x26, 591
        andi    x22, x23, -1691
        sll     x6, x24, x13
        sltu    x24, x30, x21
        srl     x7, x15, x5
        blt     x21, x7, .Lr31
        ori     x21, x21, -834
.Lr31:
        jal     ra, random_leaf_2
        srai    x13, x11, 24
        srl     x16, x13, x30
        bge     x5, x23, .Lr32
.Lr32:
        li      s1, 5
.Lr33:
        and     x23, x12, x30
        xori    x21, x5, -1006
        div     x10, x15, x21
        andi    x11, x25, -1848
        addi    s1, s1, -1
        bnez    s1, .Lr33
        bgeu    x19, x10, .Lr34
        or      x20, x0, x11
        lbu     x6, 14(s0)
.Lr34:
        sub     x16, x19, x7
        sh      x23, 156(s0)
        blt     x12, x19, .Lr35
        sltu    x30, x16, x17
.Lr35:
        bgeu    x29, x11, .Lr36
        lhu     x25, 102(s0)
.Lr36:
        jal     ra, random_leaf_1
        div     x10, x16, x31
        andi    x7, x14, 1707
        auipc   x25, 616922
        sub     x25, x25, tp
        lh      x5, 136(s0)
        li      s1, 4
.Lr37:
        sll     x10, x10, x13
        addi    s1, s1, -1
        bnez    s1, .Lr37
        bgeu    x5, x31, .Lr38
.Lr38:
        bge     x25, x5, .Lr39
        add     x26, x25, x20
.Lr39:
        blt     x25, x20, .Lr40
        or      x20, x27, x5
        sra     x20, x0, x26
        sb      x21, 17(s0)
.Lr40:
        bltu    x6, x16, .Lr41
        sb      x24, 136(s0)
        sb      x12, 45(s0)
        srai    x5, x10, 27
.Lr41:
        lhu     x29, 54(s0)
        and     x24, x24, x21
        auipc   x20, 222836
        sub     x20, x20, tp
        mulhu   x6, x22, x28
        divu    x29, x0, x24
        add     x30, x14, x20
        lh      x0, 132(s0)
        xori    x14, x7, 1661
        sw      x26, 52(s0)
        add     x12, x27, x17
        auipc   x30, 321051
        sub     x30, x30, tp
        lhu     x5, 20(s0)
        srai    x6, x14, 28
        xor     x20, x24, x22
        or      x31, x12, x12
        divu    x12, x21, x16
        jal     ra, random_leaf_4
        li      s1, 5
.Lr42:
        mulh    x30, x14, x29
        slli    x26, x5, 14
        mul     x10, x31, x5
        divu    x28, x27, x17
        addi    s1, s1, -1
        bnez    s1, .Lr42
        li      s1, 4
.Lr43:
        srai    x19, x21, 27
        xor     x17, x20, x26
        auipc   x31, 1000886
        sub     x31, x31, tp
        addi    s1, s1, -1
        bnez    s1, .Lr43
        jal     ra, random_leaf_2
        lbu     x19, 204(s0)
        lb      x11, 12(s0)
        mulh    x15, x17, x17
        beq     x25, x12, .Lr44
.Lr44:
        sltu    x30, x15, x29
        beq     x22, x31, .Lr45
        addi    x20, x16, 1549
        add     x31, x30, x31
.Lr45:
        bgeu    x29, x10, .Lr46
        and     x5, x0, x25
        auipc   x31, 861797
        sub     x31, x31, tp
        lw      x26, 240(s0)
.Lr46:
        li      s1, 5
.Lr47:
        lhu     x17, 210(s0)
        mulh    x25, x29, x28
        auipc   x20, 609578
        sub     x20, x20, tp
        addi    s1, s1, -1
        bnez    s1, .Lr47
        sra     x10, x10, x11
        sub     x10, x10, x26
        mulhu   x10, x20, x27
        ori     x12, x27, -645
        slli    x6, x26, 0
        li      s1, 1
.Lr48:
        slt     x15, x10, x28
        xori    x24, x5, -1275
        sb      x15, 140(s0)
        lw      x27, 72(s0)
        xori    x28, x29, -1132
        mulhu   x17, x13, x31
        addi    s1, s1, -1
        bnez    s1, .Lr48
        sw      x23, 68(s0)
        xori    x14, x20, -276
        add     x17, x15, x11
        lui     x27, 366024
        slt     x7, x19, x19
        lh      x26, 210(s0)
        li      s1, 3
.Lr49:
        lh      x21, 38(s0)
        mulhsu  x16, x10, x6
        sub     x22, x21, x5
        andi    x23, x20, -697
        addi    s1, s1, -1
        bnez    s1, .Lr49
        jal     ra, random_leaf_4
        sh      x15, 150(s0)
        sh      x24, 68(s0)
        sltu    x26, x16, x16
        lbu     x29, 132(s0)
        ori     x31, x20, -363
        jal     ra, random_leaf_3
        slti    x28, x11, 854
        lui     x7, 930246
        srli    x15, x27, 10
        rem     x25, x29, x16
        lbu     x26, 170(s0)
        ori     x28, x28, 1927
        sh      x5, 202(s0)
        sub     x27, x22, x16
        srl     x15, x11, x0
        bltu    x5, x17, .Lr50
.Lr50:
        xori    x28, x26, -1902
        mulhsu  x12, x20, x13
        ori     x17, x29, 47
        lh      x30, 130(s0)
        addi    x14, x13, -258
        sltiu   x28, x27, -310
        rem     x11, x21, x19
        lbu     x15, 146(s0)
        slt     x11, x7, x23
        srl     x0, x27, x21
        div     x23, x31, x20
        lbu     x26, 172(s0)
        remu    x20, x27, x14
        xori    x10, x17, 1918
        bne     x0, x14, .Lr51
        auipc   x5, 310504
        sub     x5, x5, tp
.Lr51:
        srl     x7, x12, x13
        mulhu   x23, x7, x14
        sltiu   x15, x26, 235
        xori    x25, x11, 1463
        mul     x20, x26, x6
        sh      x22, 82(s0)
        mulhu   x25, x16, x11
        srli    x14, x24, 3
        sltiu   x31, x13, 1390
        or      x31, x12, x5
        rem     x21, x0, x29
        sll     x28, x28, x6
        ori     x11, x24, -1037
        lui     x19, 414556
        and     x17, x16, x27
        li      s1, 2
.Lr52:
        auipc   x5, 374410
        sub     x5, x5, tp
        xor     x25, x0, x11
        addi    s1, s1, -1
        bnez    s1, .Lr52
        jal     ra, random_leaf_3
        lb      x16, 201(s0)
        div     x28, x0, x20
        lbu     x13, 168(s0)
        lb      x17, 93(s0)
        jal     ra, random_leaf_1
        sb      x21, 6(s0)
        slli    x6, x16, 27
        sub     x23, x11, x19
        sb      x20, 79(s0)
        slti    x13, x27, -1775
        blt     x11, x5, .Lr53
.Lr53:
        li      s1, 4
.Lr54:
        slti    x19, x19, 155
        add     x23, x5, x22
        sb      x31, 200(s0)
        divu    x27, x31, x7
        lw      x25, 116(s0)
        sltiu   x21, x12, -535
        addi    s1, s1, -1
        bnez    s1, .Lr54
        bge     x22, x7, .Lr55
.Lr55:
        blt     x19, x21, .Lr56
.Lr56:
        xori    x10, x5, -902
        addi    x12, x16, 128
        srl     x28, x26, x22
        rem     x24, x20, x26
        auipc   x21, 388206
        sub     x21, x21, tp
        srl     x0, x30, x28
        sll     x14, x25, x28
        li      s1, 1
.Lr57:
        xor     x31, x15, x21
        addi    s1, s1, -1
        bnez    s1, .Lr57
        beq     x29, x31, .Lr58
        sub     x20, x20, x29
        addi    x0, x7, -36
.Lr58:
        sb      x22, 151(s0)
        addi    x13, x20, 416
        bltu    x31, x21, .Lr59
        lui     x31, 613658
.Lr59:
        sb      x22, 61(s0)
        divu    x12, x30, x21
        ori     x30, x26, 1763
        and     x5, x21, x29
        sltiu   x15, x22, 1355
        srai    x17, x29, 14
        lui     x12, 900295
        sltu    x22, x20, x14
        blt     x0, x10, .Lr60
        slti    x25, x31, 1945
        lb      x16, 183(s0)
        auipc   x6, 574290
        sub     x6, x6, tp
.Lr60:
        lb      x11, 18(s0)
        and     x12, x15, x0
        mulh    x5, x24, x20
        ori     x0, x23, -1782
        lw      x5, 160(s0)
        xori    x22, x16, -788
        lbu     x10, 42(s0)
        sub     x13, x12, x17
        xori    x7, x22, 934
        sltiu   x12, x11, -597
        sra     x11, x22, x7
        rem     x31, x28, x29
        remu    x13, x15, x11
        auipc   x30, 1027028
        sub     x30, x30, tp
        lw      x27, 32(s0)
        slti    x5, x29, 12
        auipc   x29, 332375
        sub     x29, x29, tp
        mul     x17, x10, x29
        ori     x13, x29, -1854
        srli    x29, x11, 10
        li      s1, 1
.Lr61:
        srli    x14, x28, 31
        sll     x5, x14, x29
        andi    x5, x13, -651
        sll     x20, x16, x16
        lui     x10, 922839
        addi    s1, s1, -1
        bnez    s1, .Lr61
        srli    x28, x0, 23
        rem     x13, x25, x11
        bgeu    x19, x6, .Lr62
        sb      x17, 21(s0)
.Lr62:
        bge     x22, x27, .Lr63
        srl     x15, x24, x10
        lb      x30, 114(s0)
        lh      x19, 158(s0)
.Lr63:
        jal     ra, random_leaf_2
        jal     ra, random_leaf_2
        blt     x29, x5, .Lr64
        lw      x22, 196(s0)
        sb      x6, 115(s0)
.Lr64:
        or      x26, x7, x0
        slli    x16, x31, 7
        auipc   x24, 898246
        sub     x24, x24, tp
        bltu    x24, x24, .Lr65
.Lr65:
        addi    x21, x15, 65
        auipc   x12, 640252
        sub     x12, x12, tp
        add     x0, x31, x24
        addi    x21, x28, 102
        blt     x24, x0, .Lr66
.Lr66:
        addi    x11, x24, 1440
        ori     x22, x17, -1412
        beq     x13, x30, .Lr67
        sltu    x30, x6, x28
        ori     x16, x23, 1332
.Lr67:
        lh      x23, 218(s0)
        sra     x19, x22, x28
        lbu     x29, 170(s0)
        bltu    x12, x28, .Lr68
        sra     x0, x19, x15
        lb      x24, 218(s0)
        or      x10, x17, x28
.Lr68:
        li      s1, 5
.Lr69:
        sb      x17, 96(s0)
        srl     x21, x5, x17
        addi    s1, s1, -1
        bnez    s1, .Lr69
        li      s1, 2
.Lr70:
        lhu     x31, 166(s0)
        andi    x0, x31, 68
        auipc   x20, 302895
        sub     x20, x20, tp
        addi    s1, s1, -1
        bnez    s1, .Lr70
        divu    x5, x22, x11
        mulhu   x16, x28, x29
        beq     x15, x22, .Lr71
        rem     x14, x6, x29
        xori    x11, x7, 1790
        mulhsu  x15, x28, x26
.Lr71:
        li      s1, 1
.Lr72:
        lui     x21, 8018
        ori     x10, x17, 1018
        rem     x28, x31, x22
        slti    x23, x10, 120
        lbu     x0, 18(s0)
        sub     x27, x21, x20
        addi    s1, s1, -1
        bnez    s1, .Lr72
        li      s1, 4
.Lr73:
        sll     x23, x17, x27
        addi    s1, s1, -1
        bnez    s1, .Lr73
        bne     x11, x31, .Lr74
        sb      x22, 250(s0)
.Lr74:
        li      s1, 4
.Lr75:
        or      x14, x15, x5
        lw      x11, 124(s0)
        lw      x10, 188(s0)
        sw      x20, 44(s0)
        mul     x22, x25, x0
        sb      x0, 52(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr75
        xor     x31, x12, x23
        add     x25, x22, x14
        sltu    x16, x12, x26
        bne     x20, x19, .Lr76
        slti    x12, x11, 711
        srai    x13, x28, 2
.Lr76:
        li      s1, 3
.Lr77:
        lui     x7, 913862
        mulhsu  x22, x19, x26
        addi    s1, s1, -1
        bnez    s1, .Lr77
        jal     ra, random_leaf_1
        lh      x11, 56(s0)
        mulhsu  x5, x24, x17
        sra     x31, x31, x28
        sra     x30, x19, x13
        sltu    x7, x10, x31
        sltu    x27, x14, x28
        lbu     x11, 208(s0)
        sh      x26, 36(s0)
        divu    x23, x10, x29
        andi    x13, x11, -444
        lhu     x10, 136(s0)
        sll     x28, x6, x22
        mulhu   x15, x11, x17
        sb      x24, 215(s0)
        lhu     x20, 14(s0)
        ori     x11, x7, -158
        lhu     x17, 192(s0)
        mulhsu  x31, x20, x20
        srl     x6, x26, x17
        slti    x19, x15, -235
        mulhsu  x6, x26, x17
        sb      x24, 215(s0)
        rem     x19, x21, x19
        addi    x22, x21, 1702
        xor     x30, x24, x14
        sh      x30, 4(s0)
        sb      x14, 115(s0)
        lhu     x30, 182(s0)
        sltiu   x19, x25, 84
        slt     x31, x13, x26
        sub     x24, x16, x23
        divu    x26, x25, x7
        mul     x6, x7, x7
        sub     x23, x27, x28
        or      x25, x27, x14
        bne     x20, x0, .Lr78
        xori    x27, x16, -1524
        lui     x5, 633476
.Lr78:
        bne     x20, x0, .Lr79
        ori     x7, x24, -1782
        remu    x25, x15, x5
        ori     x17, x15, 985
.Lr79:
        bge     x29, x7, .Lr80
.Lr80:
        andi    x25, x10, 667
        lui     x25, 525482
        ori     x19, x13, 2040
        lb      x0, 93(s0)
        srl     x21, x26, x26
        ori     x0, x10, 1171
        sra     x29, x24, x11
        lhu     x16, 92(s0)
        andi    x14, x15, 1476
        sw      x14, 140(s0)
        sltiu   x21, x22, -1667
        rem     x25, x21, x24
        or      x20, x30, x24
        sw      x28, 240(s0)
        lh      x12, 188(s0)
        lw      x7, 124(s0)
        li      s1, 1
.Lr81:
        xori    x15, x20, -375
        lui     x17, 622144
        xori    x29, x31, 1182
        addi    s1, s1, -1
        bnez    s1, .Lr81
        jal     ra, random_leaf_3
        sw      x11, 68(s0)
        sh      x21, 128(s0)
        sra     x20, x27, x7
        lhu     x24, 56(s0)
        jal     ra, random_leaf_2
        sll     x0, x6, x22
        lbu     x23, 31(s0)
        slt     x31, x21, x11
        sltu    x12, x20, x11
        lui     x14, 443455
        andi    x20, x19, 1190
        divu    x16, x30, x19
        andi    x25, x25, -1531
        jal     ra, random_leaf_3
        jal     ra, random_leaf_4
        jal     ra, random_leaf_4
        jal     ra, random_leaf_4
        bne     x0, x16, .Lr82
        sltiu   x31, x14, 1598
        auipc   x24, 990901
        sub     x24, x24, tp
        srli    x30, x0, 29
.Lr82:
        li      s1, 4
.Lr83:
        sltu    x14, x0, x29
        sh      x11, 56(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr83
        sh      x15, 18(s0)
        addi    x14, x17, 1445
        sll     x28, x19, x20
        lh      x23, 82(s0)
        rem     x16, x7, x12
        lw      x25, 244(s0)
        sra     x16, x29, x26
        xor     x19, x12, x23
        bgeu    x14, x15, .Lr84
        and     x23, x12, x29
        lui     x26, 473610
.Lr84:
        bne     x31, x27, .Lr85
        addi    x22, x12, -1905
        xori    x13, x12, -1789
.Lr85:
        divu    x27, x20, x10
        srl     x20, x21, x26
        mul     x23, x19, x0
        divu    x30, x13, x21
        lh      x31, 190(s0)
        sltiu   x28, x11, 118
        slt     x17, x13, x22
        slti    x26, x28, 1345
        rem     x7, x24, x25
        sw      x26, 224(s0)
        beq     x10, x14, .Lr86
.Lr86:
        sh      x26, 206(s0)
        andi    x30, x28, -1093
        mulhu   x0, x23, x6
        or      x23, x17, x15
        jal     ra, random_leaf_2
        bgeu    x7, x24, .Lr87
        addi    x5, x25, -1414
.Lr87:
        rem     x12, x26, x0
        lh      x31, 250(s0)
        sb      x16, 158(s0)
        lui     x17, 922235
        mulh    x25, x11, x15
        li      s1, 3
.Lr88:
        div     x26, x31, x17
        addi    s1, s1, -1
        bnez    s1, .Lr88
        jal     ra, random_leaf_3
        sltiu   x11, x29, -1388
        lbu     x17, 123(s0)
        ori     x22, x21, 85
        xori    x20, x5, -2017
        slli    x13, x27, 24
        lui     x15, 147472
        mulhsu  x14, x10, x25
        auipc   x30, 945253
        sub     x30, x30, tp
        srli    x23, x24, 24
        and     x7, x15, x25
        ori     x10, x20, 771
        auipc   x23, 839150
        sub     x23, x23, tp
        rem     x0, x25, x23
        slli    x30, x20, 17
        srl     x11, x12, x24
        sb      x11, 21(s0)
        or      x0, x16, x0
        sra     x12, x29, x20
        divu    x0, x0, x6
        lui     x10, 994097
        xori    x31, x25, 1112
        ori     x26, x17, -259
        sll     x12, x23, x24
        sw      x30, 120(s0)
        lw      x12, 112(s0)
        bne     x19, x27, .Lr89
        sra     x31, x25, x29
.Lr89:
        blt     x12, x24, .Lr90
        sh      x30, 124(s0)
        lui     x30, 651441
.Lr90:
        sh      x5, 48(s0)
        mulh    x7, x20, x27
        sll     x12, x11, x28
        lui     x14, 456528
        xori    x0, x22, 385
        add     x10, x27, x17
        mulhu   x7, x27, x14
        sw      x13, 8(s0)
        slli    x11, x23, 3
        srai    x12, x25, 12
        and     x12, x21, x16
        lw      x0, 124(s0)
        slt     x22, x20, x25
        lbu     x27, 89(s0)
        blt     x0, x29, .Lr91
        add     x28, x23, x22
        remu    x6, x14, x22
        andi    x10, x30, -10
.Lr91:
        li      s1, 2
.Lr92:
        ori     x19, x29, 1425
        mulh    x24, x27, x6
        auipc   x15, 749986
        sub     x15, x15, tp
        addi    s1, s1, -1
        bnez    s1, .Lr92
        jal     ra, random_leaf_4
        beq     x14, x15, .Lr93
        div     x6, x19, x12
        sll     x5, x12, x26
.Lr93:
        bltu    x17, x13, .Lr94
        slti    x27, x17, 1423
        sltiu   x15, x28, 1087
.Lr94:
        bge     x17, x15, .Lr95
        div     x7, x30, x12
        sh      x28, 152(s0)
        sw      x28, 108(s0)
.Lr95:
        andi    x29, x14, -1491
        lhu     x30, 128(s0)
        sb      x0, 125(s0)
        srai    x12, x28, 0
        mulh    x25, x24, x14
        lb      x5, 197(s0)
        lhu     x31, 254(s0)
        bge     x30, x15, .Lr96
.Lr96:
        mulhsu  x31, x14, x27
        ori     x31, x0, 1200
        sltiu   x11, x30, -343
        lb      x19, 103(s0)
        andi    x16, x28, -666
        sb      x21, 6(s0)
        sra     x5, x25, x31
        sb      x30, 200(s0)
        lb      x23, 60(s0)
        andi    x6, x15, 1536
        srl     x10, x10, x7
        lui     x25, 1047068
        sw      x22, 212(s0)
        sra     x13, x15, x22
        lh      x12, 154(s0)
        bgeu    x21, x13, .Lr97
        lbu     x17, 118(s0)
        sb      x16, 118(s0)
        and     x21, x24, x0
.Lr97:
        lbu     x14, 186(s0)
        sw      x31, 140(s0)
        or      x6, x7, x10
        auipc   x0, 514125
        sub     x0, x0, tp
        sh      x7, 134(s0)
        mulh    x27, x21, x24
        lbu     x11, 102(s0)
        sltu    x19, x29, x10
        li      s1, 2
.Lr98:
        lh      x28, 222(s0)
        slti    x31, x0, -155
        sh      x14, 196(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr98
        bgeu    x29, x13, .Lr99
.Lr99:
        slli    x31, x22, 3
        sw      x0, 48(s0)
        div     x29, x20, x27
        sltiu   x14, x20, 870
        jal     ra, random_leaf_1
        sh      x24, 122(s0)
        lw      x25, 164(s0)
        ori     x14, x21, 948
        lb      x5, 232(s0)
        xor     x12, x10, x22
        xor     x29, x11, x23
        rem     x10, x22, x7
        sll     x14, x31, x30
        divu    x30, x19, x6
        lui     x22, 802116
        jal     ra, random_leaf_3
        li      s1, 1
.Lr100:
        and     x24, x26, x6
        slt     x10, x7, x11
        addi    x26, x30, 188
        srai    x0, x19, 10
        auipc   x19, 900295
        sub     x19, x19, tp
        addi    s1, s1, -1
        bnez    s1, .Lr100
        sb      x14, 38(s0)
        lw      x19, 28(s0)
        srai    x21, x6, 17
        auipc   x7, 333145
        sub     x7, x7, tp
        lhu     x0, 96(s0)
        sb      x27, 93(s0)
        sw      x22, 12(s0)
        lhu     x31, 138(s0)
        li      s1, 4
.Lr101:
        slt     x0, x23, x12
        addi    s1, s1, -1
        bnez    s1, .Lr101
        mulhu   x29, x29, x5
        remu    x0, x21, x29
        slti    x10, x25, 757
        sll     x14, x10, x26
        lb      x23, 156(s0)
        addi    x13, x13, 1144
        auipc   x20, 747668
        sub     x20, x20, tp
        jal     ra, random_leaf_2
        slli    x19, x30, 5
        lui     x20, 384678
        slti    x24, x19, 1285
        sltu    x26, x27, x30
        sltiu   x11, x22, -1108
        beq     x28, x11, .Lr102
        remu    x6, x6, x16
        mulhsu  x13, x30, x13
        sltiu   x20, x19, 595
.Lr102:
        blt     x17, x12, .Lr103
.Lr103:
        jal     ra, random_leaf_1
        slti    x27, x24, -1691
        xori    x21, x19, -1544
        li      s1, 3
.Lr104:
        lhu     x21, 26(s0)
        addi    x0, x28, -1954
        addi    s1, s1, -1
        bnez    s1, .Lr104
        li      s1, 1
.Lr105:
        rem     x28, x29, x27
        lh      x13, 82(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr105
        li      s1, 1
.Lr106:
        lh      x13, 46(s0)
        slti    x15, x14, 1430
        mul     x6, x29, x0
        ori     x21, x10, 69
        xori    x16, x17, -1138
        srai    x27, x28, 5
        addi    s1, s1, -1
        bnez    s1, .Lr106
        bltu    x31, x21, .Lr107
        andi    x17, x12, -1225
.Lr107:
        sh      x17, 140(s0)
        xor     x25, x24, x23
        add     x10, x23, x17
        srai    x0, x17, 15
        lb      x12, 96(s0)
        sh      x15, 222(s0)
        and     x24, x14, x11
        ori     x26, x29, 261
        srli    x0, x21, 9
        lui     x19, 779063
        auipc   x11, 108711
        sub     x11, x11, tp
        lhu     x0, 44(s0)
        jal     ra, random_leaf_1
        lui     x0, 374977
        sltiu   x25, x11, -735
        xori    x29, x25, 571
        lui     x11, 682472
        li      s1, 2
.Lr108:
        sltu    x5, x27, x15
        mulh    x5, x21, x0
        sw      x16, 12(s0)
        sb      x19, 197(s0)
        lw      x22, 216(s0)
        sub     x25, x28, x0
        addi    s1, s1, -1
        bnez    s1, .Lr108
        xori    x30, x12, -1461
        sb      x15, 249(s0)
        sh      x16, 246(s0)
        sub     x20, x16, x30
        ori     x29, x22, -1506
        remu    x10, x23, x22
        srl     x28, x7, x23
        li      s1, 1
.Lr109:
        mulhsu  x5, x5, x24
        xori    x31, x13, 1159
        or      x24, x10, x20
        sh      x11, 110(s0)
        addi    x10, x30, 501
        sltiu   x23, x21, 604
        addi    s1, s1, -1
        bnez    s1, .Lr109
        sb      x13, 80(s0)
        andi    x28, x29, 1667
        sb      x21, 126(s0)
        slt     x5, x30, x19
        li      s1, 5
.Lr110:
        sh      x13, 80(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr110
        bge     x26, x24, .Lr111
        srli    x12, x26, 10
        srli    x6, x25, 29
        sh      x20, 144(s0)
.Lr111:
        andi    x13, x11, 321
        lui     x15, 217547
        srai    x17, x31, 4
        lh      x24, 170(s0)
        rem     x5, x5, x30
        sb      x24, 192(s0)
        bltu    x13, x13, .Lr112
        lhu     x0, 162(s0)
        xori    x11, x13, 1776
.Lr112:
        lhu     x20, 172(s0)
        bgeu    x23, x29, .Lr113
        mulhsu  x16, x12, x15
        andi    x5, x27, 126
.Lr113:
        li      s1, 3
.Lr114:
        sb      x30, 19(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr114
        srl     x15, x15, x20
        srai    x25, x21, 24
        addi    x13, x6, -585
        addi    x13, x21, -577
        sb      x17, 110(s0)
        or      x26, x5, x17
        sb      x23, 40(s0)
        mulhu   x21, x16, x26
        sltu    x30, x26, x5
        sb      x17, 101(s0)
        sh      x23, 38(s0)
        lhu     x11, 4(s0)
        sll     x27, x10, x31
        sltiu   x6, x30, 1511
        sub     x21, x12, x14
        sltiu   x25, x16, 1949
        sub     x7, x5, x5
        slli    x19, x25, 26
        lh      x26, 206(s0)
        addi    x13, x24, 480
        xor     x13, x25, x20
        slli    x21, x13, 9
        sb      x20, 254(s0)
        or      x13, x16, x15
        srl     x6, x13, x17
        sltiu   x30, x30, 1514
        andi    x13, x19, 299
        and     x19, x5, x12
        lw      x28, 96(s0)
        sh      x22, 112(s0)
        add     x22, x6, x30
        addi    x6, x29, -1815
        add     x10, x22, x17
        and     x26, x13, x26
        ori     x28, x12, -685
        sh      x12, 202(s0)
        slt     x30, x28, x30
        add     x0, x28, x27
        div     x14, x14, x14
        mulhsu  x26, x11, x24
        lw      x24, 76(s0)
        mulhu   x19, x25, x12
        sb      x31, 252(s0)
        sll     x14, x30, x30
        xor     x6, x16, x27
        li      s1, 3
.Lr115:
        lui     x15, 77661
        srli    x22, x5, 23
        addi    s1, s1, -1
        bnez    s1, .Lr115
        li      s1, 5
.Lr116:
        xor     x29, x6, x21
        lh      x7, 100(s0)
        lb      x0, 234(s0)
        slti    x15, x27, -909
        sh      x17, 122(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr116
        mul     x5, x12, x14
        srai    x11, x13, 22
        lbu     x27, 100(s0)
        lh      x21, 166(s0)
        or      x14, x28, x0
        blt     x19, x16, .Lr117
        sh      x25, 164(s0)
        sb      x22, 193(s0)
.Lr117:
        bne     x23, x6, .Lr118
        mulhsu  x26, x17, x23
        lhu     x25, 188(s0)
.Lr118:
        blt     x30, x5, .Lr119
        andi    x0, x28, -1167
.Lr119:
        lhu     x23, 196(s0)
        slti    x12, x21, 1107
        sw      x29, 188(s0)
        slti    x25, x7, 1531
        lui     x0, 669643
        auipc   x19, 594037
        sub     x19, x19, tp
        div     x10, x5, x25
        li      s1, 3
.Lr120:
        sw      x7, 12(s0)
        lhu     x20, 114(s0)
        addi    s1, s1, -1
        bnez    s1, .Lr120
        beq     x20, x20, .Lr121
.Lr121:
        mv      ra, s2
        li      a0, 1
        ret
random_leaf_1:
        srai    x19, x23, 13
        ret
random_leaf_2:
        lb      x17, 94(s0)
        sltu    x30, x25, x29
        ret
random_leaf_3:
        ori     x24, x26, 1713
        sltiu   x31, x25, -1745
        srai    x19, x24, 29
        sll     x29, x15, x5
        sltiu   x28, x13, 742
        sltu    x16, x23, x22
        ret
random_leaf_4:
        rem     x31, x13, x28
        ret
