# ============================================================================
# top_mac_random_1.S  Random MAC and ALU code, made by gen_top_mac_random.py (seed 1)
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN_BANKS MBP_OWN_TRANSFER, 4, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU ADD
        VCFG    0, 0x0014376d
        VCFG    2, 0x3ffc2b4e
        VCFG    4, 0x000c002e
        li      a0, 5
        li      a1, 0x1
        VALU    2, 2

# MAC COPY
        VMCFG   0, 0x00145d3a
        VMCFG   4, 0x3ffc4d42
        li      a0, 2
        li      a1, 0x91eb79fa
        VMAC    5, 0

# MAC CMUL
        VMCFG   0, 0x000560cc
        VMCFG   1, 0x020c0084
        VMCFG   2, 0x00025077
        VMCFG   3, 0x00080000
        VMCFG   4, 0x000c47fc
        li      a0, 250
        li      a1, 0x0
        VMAC    1, 0

# MAC SEARCH
        VMCFG   0, 0x0000596c
        li      a0, 4
        li      a1, 0x2b0b8c12
        VMAC    3, 0

# ALU CORR
        VCFG    6, 0x000c0005
        VCFG    7, 0x0040e2a2
        VCFG    0, 0x001426b0
        VCFG    2, 0x3ff810aa
        VCFG    4, 0x3ff930b9
        VCFG    5, 0x009c0090
        li      a0, 7
        li      a1, 0x0
        VALU    0, 17

# MAC COPY
        VMCFG   0, 0x00027a47
        VMCFG   1, 0x000a0000
        VMCFG   4, 0x3ff841e1
        li      a0, 4096
        li      a1, 0xa6048457
        VMAC    5, 1

# ALU THR
        VCFG    0, 0x3ff81813
        VCFG    4, 0x000226f6
        VCFG    5, 0x00010000
        li      a0, 3
        li      a1, 0x13107
        VALU    6, 0

# MAC CMAC
        VMCFG   6, 0x001e0002
        VMCFG   0, 0x3ff87979
        VMCFG   2, 0x00044a69
        VMCFG   4, 0x3ff86900
        li      a0, 8
        li      a1, 0x3
        VMAC    0, 3
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC SEARCH
        VMCFG   0, 0x00146b00
        li      a0, 5
        li      a1, 0xd67393d6
        VMAC    3, 0

# MAC CMAC
        VMCFG   6, 0x00110001
        VMCFG   0, 0x3ff4782b
        VMCFG   2, 0x3ffc63a5
        VMCFG   4, 0x3ff54d64
        VMCFG   5, 0x03280b70
        li      a0, 2
        li      a1, 0x1
        VMAC    0, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMUL
        VMCFG   0, 0x3ff54e03
        VMCFG   1, 0x02640c80
        VMCFG   2, 0x0002529d
        VMCFG   3, 0x00040000
        VMCFG   4, 0x3ffc7975
        li      a0, 16
        li      a1, 0x0
        VMAC    1, 0

# MAC SEARCH
        VMCFG   0, 0x00024147
        VMCFG   1, 0x00020000
        li      a0, 2
        li      a1, 0xaba018ea
        VMAC    3, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU MIN
        VCFG    0, 0x00043dec
        VCFG    2, 0x3ff80968
        VCFG    4, 0x00102a10
        li      a0, 250
        li      a1, 0x1
        VALU    5, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY
        VMCFG   0, 0x00054b6e
        VMCFG   1, 0x028c099c
        VMCFG   2, 0x00057c00
        VMCFG   3, 0x03c40a94
        VMCFG   4, 0x3ffd654d
        VMCFG   5, 0x01ac04e8
        li      a0, 7
        li      a1, 0x1900007
        VMAC    4, 1

# MAC COPY
        VMCFG   0, 0x00084c7e
        VMCFG   4, 0x00047a78
        li      a0, 4096
        li      a1, 0x93090287
        VMAC    5, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU SUB
        VCFG    0, 0x000921b1
        VCFG    1, 0x01a00128
        VCFG    2, 0x00040267
        VCFG    4, 0x00021b7e
        VCFG    5, 0x00050000
        li      a0, 100
        li      a1, 0x1
        VALU    3, 2

# ALU MAX
        VCFG    0, 0x00041a3b
        VCFG    2, 0x00150acc
        VCFG    3, 0x036809a0
        VCFG    4, 0x00023104
        VCFG    5, 0x00030000
        li      a0, 250
        li      a1, 0x1
        VALU    4, 2

# ALU ADD
        VCFG    0, 0x00051912
        VCFG    1, 0x039406e0
        VCFG    2, 0x00110a68
        VCFG    3, 0x03740898
        VCFG    4, 0x00023841
        VCFG    5, 0x00030000
        li      a0, 4
        li      a1, 0x1
        VALU    2, 2

# MAC CMUL
        VMCFG   0, 0x00027cd5
        VMCFG   1, 0x00070000
        VMCFG   2, 0x000567c7
        VMCFG   3, 0x01e007c4
        VMCFG   4, 0x3ffd4d86
        VMCFG   5, 0x03840af8
        li      a0, 8
        li      a1, 0x0
        VMAC    1, 0

# ALU CORR
        VCFG    6, 0x00110020
        VCFG    7, 0x00382f21
        VCFG    0, 0x00021bcc
        VCFG    1, 0x00090000
        VCFG    2, 0x0009355d
        VCFG    3, 0x014404c4
        VCFG    4, 0x3ffc2549
        li      a0, 5
        li      a1, 0x0
        VALU    0, 1

# MAC BFLY
        VMCFG   0, 0x000871ab
        VMCFG   2, 0x000c6b22
        VMCFG   4, 0x00144546
        li      a0, 100
        li      a1, 0x9f0002
        VMAC    4, 1

# MAC CMAC
        VMCFG   6, 0x000e0003
        VMCFG   0, 0x0000429f
        VMCFG   2, 0x00086c3c
        VMCFG   4, 0x3ff87cb6
        li      a0, 250
        li      a1, 0x1
        VMAC    0, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x0019560e
        VMCFG   1, 0x0114060c
        VMCFG   2, 0x000860ac
        VMCFG   4, 0x000477c0
        li      a0, 3
        li      a1, 0x1a20009
        VMAC    4, 0

# MAC SEARCH
        VMCFG   0, 0x000154de
        VMCFG   1, 0x039402b0
        li      a0, 5
        li      a1, 0xc1e6415a
        VMAC    3, 0

# MAC MAG2
        VMCFG   6, 0x000f0003
        VMCFG   0, 0x0000745e
        VMCFG   4, 0x000269f5
        VMCFG   5, 0x000a0000
        li      a0, 16
        li      a1, 0x0
        VMAC    2, 2

# MAC COPY
        VMCFG   0, 0x00006fc0
        VMCFG   4, 0x00025686
        VMCFG   5, 0x00070000
        li      a0, 33
        li      a1, 0x8a0f4283
        VMAC    5, 0

# MAC COPY
        VMCFG   0, 0x000c6573
        VMCFG   4, 0x00004650
        li      a0, 4096
        li      a1, 0x84546026
        VMAC    5, 0

# ALU DESCR
        VCFG    7, 0x00dc7a92
        VCFG    0, 0x00040fc4
        VCFG    4, 0x0008194e
        li      a0, 16
        li      a1, 0x0
        VALU    1, 0

# ALU THR
        VCFG    0, 0x3ff43052
        VCFG    4, 0x000d0cf9
        VCFG    5, 0x033c0b54
        li      a0, 16
        li      a1, 0xb66d
        VALU    6, 0

# ALU MAX
        VCFG    0, 0x000c2327
        VCFG    2, 0x3ff8023b
        VCFG    4, 0x00001e28
        li      a0, 33
        li      a1, 0x3
        VALU    4, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC SEARCH
        VMCFG   0, 0x00085aaf
        li      a0, 512
        li      a1, 0x3579c67e
        VMAC    3, 0

# MAC CMAC
        VMCFG   6, 0x00150001
        VMCFG   0, 0x001543b7
        VMCFG   1, 0x01ac02c0
        VMCFG   2, 0x3ff46a8c
        VMCFG   4, 0x000c57d0
        li      a0, 64
        li      a1, 0x4
        VMAC    0, 2

# MAC MAG2
        VMCFG   6, 0x00120003
        VMCFG   0, 0x001044bd
        VMCFG   4, 0x000c5eb3
        li      a0, 16
        li      a1, 0x0
        VMAC    2, 1

# ALU MIN
        VCFG    0, 0x000019c6
        VCFG    2, 0x00020a48
        VCFG    3, 0x00070000
        VCFG    4, 0x000435f9
        li      a0, 16
        li      a1, 0x0
        VALU    5, 2
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC COPY
        VMCFG   0, 0x3ff54321
        VMCFG   1, 0x02d002c0
        VMCFG   4, 0x000968b2
        VMCFG   5, 0x02000730
        li      a0, 64
        li      a1, 0xd67e8ecf
        VMAC    5, 0

# ALU CORR
        VCFG    6, 0x0010000c
        VCFG    7, 0x0097f763
        VCFG    0, 0x0002117a
        VCFG    1, 0x00020000
        VCFG    4, 0x00023a39
        VCFG    5, 0x00080000
        li      a0, 100
        li      a1, 0x0
        VALU    0, 16

# ALU MAX
        VCFG    0, 0x000221d3
        VCFG    1, 0x000b0000
        VCFG    2, 0x000c0428
        VCFG    4, 0x00021076
        VCFG    5, 0x00050000
        li      a0, 250
        li      a1, 0x0
        VALU    4, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMAC
        VMCFG   6, 0x000c0002
        VMCFG   0, 0x00085e52
        VMCFG   2, 0x00004893
        VMCFG   4, 0x000077c7
        li      a0, 16
        li      a1, 0x3
        VMAC    0, 0

# MAC CMAC
        VMCFG   6, 0x001d0004
        VMCFG   0, 0x0000523e
        VMCFG   2, 0x3ff47250
        VMCFG   4, 0x00056158
        VMCFG   5, 0x013800f0
        li      a0, 64
        li      a1, 0x3
        VMAC    0, 2

# ALU CORR
        VCFG    6, 0x00060048
        VCFG    7, 0x000a452b
        VCFG    0, 0x0002041a
        VCFG    1, 0x00080000
        VCFG    4, 0x001020c9
        li      a0, 64
        li      a1, 0x0
        VALU    0, 3

# MAC SEARCH
        VMCFG   0, 0x00026429
        VMCFG   1, 0x00060000
        li      a0, 3
        li      a1, 0x625d4dd2
        VMAC    3, 1

# MAC MAG2
        VMCFG   6, 0x00160004
        VMCFG   0, 0x00047426
        VMCFG   4, 0x001050f7
        li      a0, 5
        li      a1, 0x4
        VMAC    2, 0

# MAC BFLY
        VMCFG   0, 0x3ffd6f2a
        VMCFG   1, 0x02680d08
        VMCFG   2, 0x3ff87a33
        VMCFG   4, 0x3ffd486b
        VMCFG   5, 0x00140868
        li      a0, 16
        li      a1, 0x1a30001
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC COPY
        VMCFG   0, 0x3ff86280
        VMCFG   4, 0x0004444e
        li      a0, 7
        li      a1, 0x5d39f1b8
        VMAC    5, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU DESCR
        VCFG    7, 0x00670f21
        VCFG    0, 0x3ff52790
        VCFG    1, 0x03f40570
        VCFG    4, 0x000414bf
        li      a0, 250
        li      a1, 0x0
        VALU    1, 0

# MAC BFLY
        VMCFG   0, 0x3ffc536c
        VMCFG   2, 0x00096b3b
        VMCFG   3, 0x028c0920
        VMCFG   4, 0x000446f4
        li      a0, 4
        li      a1, 0x330009
        VMAC    4, 0

# MAC COPY
        VMCFG   0, 0x000958d4
        VMCFG   1, 0x026c07e4
        VMCFG   4, 0x00007bbf
        li      a0, 8
        li      a1, 0x48a3ff76
        VMAC    5, 0

# ALU CORR
        VCFG    6, 0x00180000
        VCFG    7, 0x007cb100
        VCFG    0, 0x00021d9e
        VCFG    1, 0x00090000
        li      a0, 7
        li      a1, 0x0
        VALU    0, 16
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC CMAC
        VMCFG   6, 0x000f000c
        VMCFG   0, 0x00157b58
        VMCFG   1, 0x02a80924
        VMCFG   2, 0x3ff94f2a
        VMCFG   3, 0x02300d18
        VMCFG   4, 0x000069d9
        li      a0, 512
        li      a1, 0x2
        VMAC    0, 2

# MAC CMUL
        VMCFG   0, 0x00025128
        VMCFG   1, 0x000c0000
        VMCFG   2, 0x3ff86902
        VMCFG   4, 0x00007096
        li      a0, 64
        li      a1, 0x0
        VMAC    1, 1

# MAC BFLY
        VMCFG   0, 0x000444a1
        VMCFG   2, 0x000d7d46
        VMCFG   3, 0x00bc0d04
        VMCFG   4, 0x3ffc5930
        li      a0, 7
        li      a1, 0x1580007
        VMAC    4, 1

# MAC SEARCH
        VMCFG   0, 0x00087fb9
        li      a0, 512
        li      a1, 0xc6e95218
        VMAC    3, 0

# ALU MIN
        VCFG    0, 0x00053433
        VCFG    1, 0x00d4040c
        VCFG    2, 0x00042cc5
        VCFG    4, 0x00041018
        li      a0, 4
        li      a1, 0x1
        VALU    5, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMAC
        VMCFG   6, 0x000f0040
        VMCFG   0, 0x000c48eb
        VMCFG   2, 0x00056c1d
        VMCFG   3, 0x01b80ad4
        VMCFG   4, 0x00027e50
        VMCFG   5, 0x00020000
        li      a0, 8
        li      a1, 0x4
        VMAC    0, 0

# MAC CMAC
        VMCFG   6, 0x00180001
        VMCFG   0, 0x3ff8793c
        VMCFG   2, 0x000056de
        VMCFG   4, 0x3ff44ac9
        li      a0, 33
        li      a1, 0x4
        VMAC    0, 1

# MAC SEARCH
        VMCFG   0, 0x00044750
        li      a0, 512
        li      a1, 0xa01d9d30
        VMAC    3, 1

# ALU THR
        VCFG    0, 0x000021de
        VCFG    4, 0x3ff404c3
        li      a0, 4
        li      a1, 0xc7ff
        VALU    6, 0

# MAC COPY
        VMCFG   0, 0x00086ad4
        VMCFG   4, 0x00057925
        VMCFG   5, 0x039c088c
        li      a0, 7
        li      a1, 0x5e209080
        VMAC    5, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC COPY
        VMCFG   0, 0x000c5733
        VMCFG   4, 0x00024199
        VMCFG   5, 0x000c0000
        li      a0, 33
        li      a1, 0x20bf8361
        VMAC    5, 0

# ALU THR
        VCFG    0, 0x00050e05
        VCFG    1, 0x02740d24
        VCFG    4, 0x00022aea
        VCFG    5, 0x00050000
        li      a0, 250
        li      a1, 0x1b066
        VALU    6, 0

# MAC CMAC
        VMCFG   6, 0x00100003
        VMCFG   0, 0x00047999
        VMCFG   2, 0x000d423a
        VMCFG   3, 0x022800c8
        VMCFG   4, 0x00026be7
        VMCFG   5, 0x00070000
        li      a0, 4
        li      a1, 0x4
        VMAC    0, 3

# ALU DESCR
        VCFG    7, 0x00f57dd6
        VCFG    0, 0x3ffc1407
        VCFG    4, 0x000c3cf7
        li      a0, 64
        li      a1, 0x0
        VALU    1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU THR
        VCFG    0, 0x00143442
        VCFG    4, 0x0002159a
        VCFG    5, 0x00020000
        li      a0, 16
        li      a1, 0xe0a8
        VALU    6, 0

# MAC SEARCH
        VMCFG   0, 0x3ffc7235
        li      a0, 7
        li      a1, 0x673dd93b
        VMAC    3, 0

# ALU MAX
        VCFG    0, 0x000226eb
        VCFG    1, 0x00030000
        VCFG    2, 0x3ffc3bae
        VCFG    4, 0x000404fa
        li      a0, 33
        li      a1, 0x1
        VALU    4, 2

# MAC CMUL
        VMCFG   0, 0x00007043
        VMCFG   2, 0x0004543e
        VMCFG   4, 0x0014633c
        li      a0, 100
        li      a1, 0x0
        VMAC    1, 1

# ALU CORR
        VCFG    6, 0x0003000c
        VCFG    7, 0x00c775b3
        VCFG    0, 0x0002338e
        VCFG    1, 0x00010000
        VCFG    2, 0x00142b66
        VCFG    4, 0x3ff41b67
        li      a0, 8
        li      a1, 0x0
        VALU    0, 17

# MAC CMUL
        VMCFG   0, 0x00025b14
        VMCFG   1, 0x00070000
        VMCFG   2, 0x00016a13
        VMCFG   3, 0x007409dc
        VMCFG   4, 0x3ffc4967
        li      a0, 8
        li      a1, 0x0
        VMAC    1, 1

# ALU MAX
        VCFG    0, 0x000529f9
        VCFG    1, 0x016408b0
        VCFG    2, 0x3ffc13e3
        VCFG    4, 0x00040f5e
        li      a0, 64
        li      a1, 0x0
        VALU    4, 2

# MAC CMAC
        VMCFG   6, 0x00160002
        VMCFG   0, 0x00107bd3
        VMCFG   2, 0x00006633
        VMCFG   4, 0x3ff843da
        li      a0, 5
        li      a1, 0x2
        VMAC    0, 0

# MAC CMAC
        VMCFG   6, 0x000e0000
        VMCFG   0, 0x000c64f9
        VMCFG   2, 0x001542b4
        VMCFG   3, 0x036001b0
        li      a0, 16
        li      a1, 0x1
        VMAC    0, 3
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC MAG2
        VMCFG   6, 0x00110005
        VMCFG   0, 0x00145526
        VMCFG   4, 0x3ff57841
        VMCFG   5, 0x00200834
        li      a0, 4096
        li      a1, 0x1
        VMAC    2, 3

# MAC CMAC
        VMCFG   6, 0x00180002
        VMCFG   0, 0x00144306
        VMCFG   2, 0x00106170
        VMCFG   4, 0x00087063
        li      a0, 512
        li      a1, 0x3
        VMAC    0, 2
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU CORR
        VCFG    6, 0x001c0048
        VCFG    7, 0x00cd9454
        VCFG    0, 0x00043ca7
        VCFG    4, 0x00082fda
        li      a0, 4
        li      a1, 0x0
        VALU    0, 3

# MAC CMAC
        VMCFG   6, 0x00160004
        VMCFG   0, 0x3ff46ef7
        VMCFG   2, 0x0002473a
        VMCFG   3, 0x00050000
        VMCFG   4, 0x3ff55aaf
        VMCFG   5, 0x023009e4
        li      a0, 4
        li      a1, 0x1
        VMAC    0, 3

# MAC MAG2
        VMCFG   6, 0x000e0000
        VMCFG   0, 0x3ff85d5a
        li      a0, 16
        li      a1, 0x1
        VMAC    2, 1

# MAC CMUL
        VMCFG   0, 0x3ff85b6b
        VMCFG   2, 0x00046734
        VMCFG   4, 0x00054a00
        VMCFG   5, 0x02cc07dc
        li      a0, 16
        li      a1, 0x0
        VMAC    1, 1

# MAC CMAC
        VMCFG   6, 0x00170010
        VMCFG   0, 0x3ffc651d
        VMCFG   2, 0x0000434e
        VMCFG   4, 0x000257de
        VMCFG   5, 0x000b0000
        li      a0, 100
        li      a1, 0x3
        VMAC    0, 3

# ALU CORR
        VCFG    6, 0x00000008
        VCFG    7, 0x00cf019e
        VCFG    0, 0x3ff53b8e
        VCFG    1, 0x018c0a98
        VCFG    4, 0x00082890
        li      a0, 16
        li      a1, 0x0
        VALU    0, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x00095741
        VMCFG   1, 0x00180740
        VMCFG   2, 0x000d7dd3
        VMCFG   3, 0x03540bac
        VMCFG   4, 0x3ffc6302
        li      a0, 16
        li      a1, 0x1f90004
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC MAG2
        VMCFG   6, 0x0018000c
        VMCFG   0, 0x3ff47210
        VMCFG   4, 0x0005440a
        VMCFG   5, 0x03ac00b4
        li      a0, 100
        li      a1, 0x4
        VMAC    2, 3

# MAC CMAC
        VMCFG   6, 0x00180010
        VMCFG   0, 0x000059a4
        VMCFG   2, 0x3ffc7f0f
        VMCFG   4, 0x00046f44
        li      a0, 64
        li      a1, 0x0
        VMAC    0, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU DESCR
        VCFG    7, 0x006a45f8
        VCFG    0, 0x001420c1
        VCFG    4, 0x0004112e
        li      a0, 100
        li      a1, 0x0
        VALU    1, 0

# MAC CMAC
        VMCFG   6, 0x00170040
        VMCFG   0, 0x00024ab4
        VMCFG   1, 0x00080000
        VMCFG   2, 0x0014701b
        VMCFG   4, 0x3ffc5b8c
        li      a0, 8
        li      a1, 0x4
        VMAC    0, 2

# ALU CORR
        VCFG    6, 0x00100010
        VCFG    7, 0x0009a047
        VCFG    0, 0x000017e4
        VCFG    2, 0x000c2cb4
        VCFG    4, 0x3ff402ab
        li      a0, 64
        li      a1, 0x0
        VALU    0, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC SEARCH
        VMCFG   0, 0x00116bf2
        VMCFG   1, 0x00400bcc
        li      a0, 64
        li      a1, 0x194ca67d
        VMAC    3, 1

# MAC SEARCH
        VMCFG   0, 0x00025131
        VMCFG   1, 0x000c0000
        li      a0, 8
        li      a1, 0x221ce34e
        VMAC    3, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x3ffd5bcc
        VMCFG   1, 0x00fc0b88
        VMCFG   2, 0x000d65fe
        VMCFG   3, 0x004405c4
        VMCFG   4, 0x3ffc4b59
        li      a0, 512
        li      a1, 0xca0002
        VMAC    4, 1

# ALU CORR
        VCFG    6, 0x000e0000
        VCFG    7, 0x0015abe5
        VCFG    0, 0x0004011f
        li      a0, 7
        li      a1, 0x0
        VALU    0, 0

# MAC BFLY
        VMCFG   0, 0x0005545e
        VMCFG   1, 0x01740300
        VMCFG   2, 0x3ffd4bb5
        VMCFG   3, 0x036c09d0
        VMCFG   4, 0x3ffd7ee6
        VMCFG   5, 0x002c0ee0
        li      a0, 33
        li      a1, 0x1910005
        VMAC    4, 0

# Results out
        WAIT_RETIRED 30
        WAIT_MAC_RETIRED 60
        li      t0, MBP_VSEQ_ACC_OVF(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)
        li      t0, MBP_VMAC_RES_MAX
        li      t3, 9
1:      lw      t1, 0(t0)
        lw      t2, 4(t0)
        addi    t3, t3, -1
        bnez    t3, 1b
        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN_BANKS MBP_OWN_TRANSFER, 4, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
