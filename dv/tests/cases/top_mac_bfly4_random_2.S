# ============================================================================
# top_mac_bfly4_random_2.S  Random MAC and ALU code, made by gen_top_mac_random.py (seed 22)
# ============================================================================

#include "top_fft4_macros.inc"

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

        la      t0, handler
        csrw    mtvec, t0
        li      t0, 0x20000
        csrs    mie, t0
        csrsi   mstatus, 8

# MAC BFLY
        VMCFG   0, 0x00084672
        VMCFG   2, 0x001861aa
        VMCFG   4, 0x000c54b8
        li      a0, 8
        li      a1, 0x250007
        VMAC    4, 1

# ALU CORR
        VCFG    6, 0x00160001
        VCFG    7, 0x001c5bbe
        VCFG    0, 0x3ff40848
        VCFG    2, 0x000415fa
        VCFG    4, 0x0000320c
        li      a0, 250
        li      a1, 0x0
        VALU    0, 1

# MAC BFLY4
        VMCFG   0, 0x00035828
        VMCFG   1, 0x00050000
        VMCFG   2, 0x00036f92
        VMCFG   3, 0x00050000
        VMCFG   4, 0x00057c6b
        VMCFG   5, 0x02380c08
        li      a0, 4
        li      a1, 0x1680003
        VMAC    6, 0

# ALU MAX
        VCFG    0, 0x3ff53355
        VCFG    1, 0x002c0348
        VCFG    2, 0x00001c3c
        VCFG    4, 0x0002081f
        VCFG    5, 0x00080000
        li      a0, 64
        li      a1, 0x0
        VALU    4, 2

# MAC BFLY4
        VMCFG   0, 0x000358f5
        VMCFG   1, 0x00040000
        VMCFG   2, 0x0003415a
        VMCFG   3, 0x00040000
        VMCFG   4, 0x001478dd
        li      a0, 250
        li      a1, 0x3a0005
        VMAC    6, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU THR
        VCFG    0, 0x3ff4136e
        VCFG    4, 0x3ff52bca
        VCFG    5, 0x02400a58
        li      a0, 8
        li      a1, 0x951
        VALU    6, 0

# ALU DESCR
        VCFG    7, 0x00d6b65e
        VCFG    0, 0x00102ffe
        VCFG    4, 0x00141618
        li      a0, 4
        li      a1, 0x0
        VALU    1, 0

# MAC MAG2
        VMCFG   6, 0x000d0000
        VMCFG   0, 0x0004664c
        li      a0, 64
        li      a1, 0x3
        VMAC    2, 3

# MAC CMAC
        VMCFG   6, 0x000d0040
        VMCFG   0, 0x001545d2
        VMCFG   1, 0x01480500
        VMCFG   2, 0x00146aa2
        VMCFG   4, 0x00015e89
        VMCFG   5, 0x006c0e6c
        li      a0, 2
        li      a1, 0x0
        VMAC    0, 3

# MAC BFLY4
        VMCFG   0, 0x0003639b
        VMCFG   1, 0x00070000
        VMCFG   2, 0x0003734d
        VMCFG   3, 0x00070000
        VMCFG   4, 0x0014559d
        li      a0, 4
        li      a1, 0x1310005
        VMAC    6, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU DESCR
        VCFG    7, 0x00e74fd5
        VCFG    0, 0x000216f6
        VCFG    1, 0x00090000
        VCFG    4, 0x00022470
        VCFG    5, 0x00050000
        li      a0, 5
        li      a1, 0x0
        VALU    1, 0

# MAC BFLY
        VMCFG   0, 0x3ff96f15
        VMCFG   1, 0x008c0ea0
        VMCFG   2, 0x000c418e
        VMCFG   4, 0x00147e16
        li      a0, 33
        li      a1, 0x1810008
        VMAC    4, 1

# MAC BFLY4
        VMCFG   0, 0x0003452b
        VMCFG   1, 0x00020000
        VMCFG   2, 0x000379b4
        VMCFG   3, 0x00020000
        VMCFG   4, 0x3ff56485
        VMCFG   5, 0x02cc032c
        li      a0, 32
        li      a1, 0x1110007
        VMAC    6, 0

# ALU THR
        VCFG    0, 0x000818a7
        VCFG    4, 0x3ff42179
        li      a0, 16
        li      a1, 0xd527
        VALU    6, 0

# MAC CMAC
        VMCFG   6, 0x00170002
        VMCFG   0, 0x000259db
        VMCFG   1, 0x000a0000
        VMCFG   2, 0x0004640e
        VMCFG   4, 0x00144775
        li      a0, 8
        li      a1, 0x3
        VMAC    0, 2
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY4
        VMCFG   0, 0x00034bdd
        VMCFG   1, 0x00060000
        VMCFG   2, 0x000373df
        VMCFG   3, 0x00060000
        VMCFG   4, 0x0015541f
        VMCFG   5, 0x02ec0158
        li      a0, 1024
        li      a1, 0xa40002
        VMAC    6, 0

# ALU DESCR
        VCFG    7, 0x003a72a7
        VCFG    0, 0x0000319d
        VCFG    4, 0x3ffc123c
        li      a0, 100
        li      a1, 0x0
        VALU    1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY4
        VMCFG   0, 0x000378bf
        VMCFG   1, 0x00070000
        VMCFG   2, 0x000364b0
        VMCFG   3, 0x00070000
        VMCFG   4, 0x3ffc5317
        li      a0, 512
        li      a1, 0x10e0006
        VMAC    6, 1

# MAC COPY
        VMCFG   0, 0x00104c71
        VMCFG   4, 0x000555cc
        VMCFG   5, 0x015c0484
        li      a0, 2
        li      a1, 0x5c4c75a0
        VMAC    5, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU ADD
        VCFG    0, 0x3ff93c47
        VCFG    1, 0x030c0a54
        VCFG    2, 0x000c0b71
        VCFG    4, 0x3ffc19ee
        li      a0, 3
        li      a1, 0x0
        VALU    2, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU SUB
        VCFG    0, 0x3ffc1058
        VCFG    2, 0x00100f4e
        VCFG    4, 0x00092c0b
        VCFG    5, 0x00a00bbc
        li      a0, 4
        li      a1, 0x2
        VALU    3, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC MAG2
        VMCFG   6, 0x00110005
        VMCFG   0, 0x3ff47f67
        VMCFG   4, 0x00045b09
        li      a0, 250
        li      a1, 0x1
        VMAC    2, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMAC
        VMCFG   6, 0x00180040
        VMCFG   0, 0x00055493
        VMCFG   1, 0x0290040c
        VMCFG   2, 0x00006748
        VMCFG   4, 0x3ff47f91
        li      a0, 7
        li      a1, 0x4
        VMAC    0, 1

# ALU ADD
        VCFG    0, 0x3ff8045c
        VCFG    2, 0x00081597
        VCFG    4, 0x000532df
        VCFG    5, 0x02900288
        li      a0, 2
        li      a1, 0x3
        VALU    2, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU THR
        VCFG    0, 0x0004120d
        VCFG    4, 0x000430f5
        li      a0, 4
        li      a1, 0x14905
        VALU    6, 0

# MAC BFLY4
        VMCFG   0, 0x0003746e
        VMCFG   1, 0x00050000
        VMCFG   2, 0x00035304
        VMCFG   3, 0x00050000
        VMCFG   4, 0x3ffd4644
        VMCFG   5, 0x03140534
        li      a0, 64
        li      a1, 0x16d0007
        VMAC    6, 1

# MAC SEARCH
        VMCFG   0, 0x001565ca
        VMCFG   1, 0x030c02c0
        li      a0, 3
        li      a1, 0xcb4d948b
        VMAC    3, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC COPY
        VMCFG   0, 0x001052ca
        VMCFG   4, 0x0010739f
        li      a0, 8
        li      a1, 0x8634a319
        VMAC    5, 0

# MAC BFLY4
        VMCFG   0, 0x00035f79
        VMCFG   1, 0x00030000
        VMCFG   2, 0x000369df
        VMCFG   3, 0x00030000
        VMCFG   4, 0x3ff5732f
        VMCFG   5, 0x03e80048
        li      a0, 32
        li      a1, 0x1e70003
        VMAC    6, 1

# MAC BFLY4
        VMCFG   0, 0x000346b9
        VMCFG   1, 0x00040000
        VMCFG   2, 0x00035b6c
        VMCFG   3, 0x00040000
        VMCFG   4, 0x000d6178
        VMCFG   5, 0x011800c0
        li      a0, 2
        li      a1, 0xdb0007
        VMAC    6, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMAC
        VMCFG   6, 0x000d0003
        VMCFG   0, 0x00045647
        VMCFG   2, 0x00046759
        VMCFG   4, 0x00024909
        VMCFG   5, 0x00050000
        li      a0, 100
        li      a1, 0x3
        VMAC    0, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY
        VMCFG   0, 0x00057a27
        VMCFG   1, 0x00a00a00
        VMCFG   2, 0x00185429
        VMCFG   4, 0x00146987
        li      a0, 8
        li      a1, 0x13e0003
        VMAC    4, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU ADD
        VCFG    0, 0x3ff43769
        VCFG    2, 0x000505f3
        VCFG    3, 0x032404e0
        VCFG    4, 0x000418be
        li      a0, 64
        li      a1, 0x0
        VALU    2, 2

# ALU ADD
        VCFG    0, 0x00050e95
        VCFG    1, 0x00d00e04
        VCFG    2, 0x001012e7
        VCFG    4, 0x3ffc39b6
        li      a0, 7
        li      a1, 0x3
        VALU    2, 2

# MAC MAG2
        VMCFG   6, 0x001b0000
        VMCFG   0, 0x3ff8557d
        li      a0, 100
        li      a1, 0x3
        VMAC    2, 3
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC MAG2
        VMCFG   6, 0x001b0001
        VMCFG   0, 0x00117e44
        VMCFG   1, 0x01fc0cac
        VMCFG   4, 0x3ff46818
        li      a0, 7
        li      a1, 0x0
        VMAC    2, 1

# MAC BFLY
        VMCFG   0, 0x3ffc46be
        VMCFG   2, 0x3ff87948
        VMCFG   4, 0x3ff467e1
        li      a0, 5
        li      a1, 0x980006
        VMAC    4, 0

# ALU ADD
        VCFG    0, 0x0000229b
        VCFG    2, 0x00040c3b
        VCFG    4, 0x3ff93ce9
        VCFG    5, 0x016c0bf4
        li      a0, 4
        li      a1, 0x1
        VALU    2, 2

# MAC CMUL
        VMCFG   0, 0x00147a44
        VMCFG   2, 0x00005442
        VMCFG   4, 0x0010404c
        li      a0, 64
        li      a1, 0x0
        VMAC    1, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU CORR
        VCFG    6, 0x00030040
        VCFG    7, 0x00c1e269
        VCFG    0, 0x00022501
        VCFG    1, 0x000a0000
        VCFG    4, 0x000c0bf1
        li      a0, 64
        li      a1, 0x0
        VALU    0, 3
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU CORR
        VCFG    6, 0x00040005
        VCFG    7, 0x00cb69b6
        VCFG    0, 0x00050848
        VCFG    1, 0x02580848
        VCFG    4, 0x00143227
        li      a0, 250
        li      a1, 0x0
        VALU    0, 16

# MAC CMUL
        VMCFG   0, 0x3ffc7f35
        VMCFG   2, 0x001462f9
        VMCFG   4, 0x000440a0
        li      a0, 250
        li      a1, 0x0
        VMAC    1, 0

# ALU ADD
        VCFG    0, 0x00021e7e
        VCFG    1, 0x00050000
        VCFG    2, 0x0010017e
        VCFG    4, 0x00042662
        li      a0, 250
        li      a1, 0x2
        VALU    2, 2
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU ADD
        VCFG    0, 0x000c2220
        VCFG    2, 0x3ffc1549
        VCFG    4, 0x00100f76
        li      a0, 250
        li      a1, 0x1
        VALU    2, 2

# ALU MIN
        VCFG    0, 0x00043165
        VCFG    2, 0x000920fc
        VCFG    3, 0x009400cc
        VCFG    4, 0x00021035
        VCFG    5, 0x00050000
        li      a0, 5
        li      a1, 0x1
        VALU    5, 2

# ALU THR
        VCFG    0, 0x00103bcc
        VCFG    4, 0x001016dd
        li      a0, 4
        li      a1, 0x975
        VALU    6, 0

# MAC SEARCH
        VMCFG   0, 0x000243cf
        VMCFG   1, 0x00090000
        li      a0, 250
        li      a1, 0xbaf45c9e
        VMAC    3, 1

# MAC BFLY4
        VMCFG   0, 0x0003604b
        VMCFG   1, 0x00040000
        VMCFG   2, 0x00035298
        VMCFG   3, 0x00040000
        VMCFG   4, 0x3ff57857
        VMCFG   5, 0x00580818
        li      a0, 100
        li      a1, 0x810000
        VMAC    6, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU MAX
        VCFG    0, 0x3ffc33a0
        VCFG    2, 0x000400ad
        VCFG    4, 0x00022946
        VCFG    5, 0x000b0000
        li      a0, 33
        li      a1, 0x3
        VALU    4, 2
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC BFLY4
        VMCFG   0, 0x00035001
        VMCFG   1, 0x00090000
        VMCFG   2, 0x0003778f
        VMCFG   3, 0x00090000
        VMCFG   4, 0x3ff46e5e
        li      a0, 32
        li      a1, 0x1b00001
        VMAC    6, 1

# MAC BFLY
        VMCFG   0, 0x000440e7
        VMCFG   2, 0x3ff86207
        VMCFG   4, 0x000559da
        VMCFG   5, 0x03440800
        li      a0, 2048
        li      a1, 0x18c0003
        VMAC    4, 0

# ALU SUB
        VCFG    0, 0x3ff831ff
        VCFG    2, 0x001026a2
        VCFG    4, 0x00040c0d
        li      a0, 4
        li      a1, 0x2
        VALU    3, 2

# MAC BFLY4
        VMCFG   0, 0x00034b97
        VMCFG   1, 0x00050000
        VMCFG   2, 0x00036d80
        VMCFG   3, 0x00050000
        VMCFG   4, 0x3ff47a5a
        li      a0, 100
        li      a1, 0x5d0003
        VMAC    6, 0

# MAC BFLY
        VMCFG   0, 0x000840f7
        VMCFG   2, 0x3ffd6bf6
        VMCFG   3, 0x03800a44
        VMCFG   4, 0x000c5657
        li      a0, 33
        li      a1, 0xc50006
        VMAC    4, 1

# ALU CORR
        VCFG    6, 0x000b000c
        VCFG    7, 0x00c1845b
        VCFG    0, 0x00022582
        VCFG    1, 0x00080000
        VCFG    4, 0x00040a8a
        li      a0, 7
        li      a1, 0x0
        VALU    0, 16

# ALU SUB
        VCFG    0, 0x0004178c
        VCFG    2, 0x3ff8394d
        VCFG    4, 0x000800a2
        li      a0, 8
        li      a1, 0x0
        VALU    3, 2

# MAC CMAC
        VMCFG   6, 0x0019000c
        VMCFG   0, 0x00025fb5
        VMCFG   1, 0x00050000
        VMCFG   2, 0x00047e09
        VMCFG   4, 0x0004434e
        li      a0, 250
        li      a1, 0x3
        VMAC    0, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC COPY
        VMCFG   0, 0x3ffd41e3
        VMCFG   1, 0x01900108
        VMCFG   4, 0x000169f1
        VMCFG   5, 0x02f00820
        li      a0, 100
        li      a1, 0x447d4276
        VMAC    5, 0

# MAC BFLY4
        VMCFG   0, 0x00037c11
        VMCFG   1, 0x000b0000
        VMCFG   2, 0x0003587f
        VMCFG   3, 0x000b0000
        VMCFG   4, 0x3ffc6e48
        li      a0, 100
        li      a1, 0x1920001
        VMAC    6, 0

# MAC BFLY
        VMCFG   0, 0x3ffd61ec
        VMCFG   1, 0x027c009c
        VMCFG   2, 0x0004463e
        VMCFG   4, 0x00145d6a
        li      a0, 64
        li      a1, 0x370002
        VMAC    4, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC SEARCH
        VMCFG   0, 0x3ff87088
        li      a0, 512
        li      a1, 0xe38a9b4c
        VMAC    3, 1

# MAC SEARCH
        VMCFG   0, 0x3ff45ab8
        li      a0, 16
        li      a1, 0x6e3dcf2d
        VMAC    3, 0

# ALU THR
        VCFG    0, 0x3ff83004
        VCFG    4, 0x3ff42be2
        li      a0, 33
        li      a1, 0x16f27
        VALU    6, 0

# MAC BFLY4
        VMCFG   0, 0x00034143
        VMCFG   1, 0x00060000
        VMCFG   2, 0x00037ef6
        VMCFG   3, 0x00060000
        VMCFG   4, 0x000c6c00
        li      a0, 4
        li      a1, 0x1620003
        VMAC    6, 1

# MAC BFLY
        VMCFG   0, 0x3ffc5ec9
        VMCFG   2, 0x00054852
        VMCFG   3, 0x00c8078c
        VMCFG   4, 0x00057ca9
        VMCFG   5, 0x03b00b2c
        li      a0, 100
        li      a1, 0x1d0009
        VMAC    4, 1

# MAC BFLY
        VMCFG   0, 0x0004416e
        VMCFG   2, 0x000d611a
        VMCFG   3, 0x03a0010c
        VMCFG   4, 0x000470bf
        li      a0, 4
        li      a1, 0x1a70003
        VMAC    4, 0

# ALU SUB
        VCFG    0, 0x00003593
        VCFG    2, 0x3ffc24df
        VCFG    4, 0x00141ebb
        li      a0, 3
        li      a1, 0x0
        VALU    3, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY4
        VMCFG   0, 0x00035834
        VMCFG   1, 0x000a0000
        VMCFG   2, 0x00036894
        VMCFG   3, 0x000a0000
        VMCFG   4, 0x0015791c
        VMCFG   5, 0x023c06e4
        li      a0, 32
        li      a1, 0x1ea0007
        VMAC    6, 1

# MAC BFLY4
        VMCFG   0, 0x00034d10
        VMCFG   1, 0x00090000
        VMCFG   2, 0x00036470
        VMCFG   3, 0x00090000
        VMCFG   4, 0x3ffd76fb
        VMCFG   5, 0x009406bc
        li      a0, 6
        li      a1, 0x580007
        VMAC    6, 1

# MAC BFLY4
        VMCFG   0, 0x000348d0
        VMCFG   1, 0x000b0000
        VMCFG   2, 0x00037940
        VMCFG   3, 0x000b0000
        VMCFG   4, 0x3ffc68c7
        li      a0, 250
        li      a1, 0x1d00004
        VMAC    6, 1

# MAC COPY
        VMCFG   0, 0x00146ddb
        VMCFG   4, 0x3ff94ae4
        VMCFG   5, 0x00dc0a14
        li      a0, 8
        li      a1, 0x33edeb2e
        VMAC    5, 1

# MAC COPY
        VMCFG   0, 0x000c66d9
        VMCFG   4, 0x000d45f2
        VMCFG   5, 0x020803fc
        li      a0, 8
        li      a1, 0x5a811102
        VMAC    5, 1

# ALU THR
        VCFG    0, 0x000801fb
        VCFG    4, 0x3ffc2f46
        li      a0, 7
        li      a1, 0x12331
        VALU    6, 0

# MAC COPY
        VMCFG   0, 0x0014411d
        VMCFG   4, 0x00046111
        li      a0, 7
        li      a1, 0x6202f7e6
        VMAC    5, 0

# ALU ADD
        VCFG    0, 0x3ffc0629
        VCFG    2, 0x3ffc21a5
        VCFG    4, 0x000433f0
        li      a0, 250
        li      a1, 0x1
        VALU    2, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY4
        VMCFG   0, 0x000363f8
        VMCFG   1, 0x00070000
        VMCFG   2, 0x00037818
        VMCFG   3, 0x00070000
        VMCFG   4, 0x3ffd449b
        VMCFG   5, 0x03ac01d4
        li      a0, 100
        li      a1, 0x2e0002
        VMAC    6, 1

# ALU SUB
        VCFG    0, 0x00003390
        VCFG    2, 0x00041555
        VCFG    4, 0x001106d1
        VCFG    5, 0x02bc04fc
        li      a0, 100
        li      a1, 0x2
        VALU    3, 2
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC CMUL
        VMCFG   0, 0x00005d4a
        VMCFG   2, 0x3ff47c9d
        VMCFG   4, 0x3ff460d1
        li      a0, 250
        li      a1, 0x0
        VMAC    1, 0

# MAC CMAC
        VMCFG   6, 0x001f0003
        VMCFG   0, 0x3ff54926
        VMCFG   1, 0x026806c8
        VMCFG   2, 0x00046251
        VMCFG   4, 0x000473b9
        li      a0, 2
        li      a1, 0x3
        VMAC    0, 3

# MAC BFLY4
        VMCFG   0, 0x000368c9
        VMCFG   1, 0x00030000
        VMCFG   2, 0x00034079
        VMCFG   3, 0x00030000
        VMCFG   4, 0x000c5096
        li      a0, 4
        li      a1, 0x1d60004
        VMAC    6, 0

# MAC BFLY4
        VMCFG   0, 0x000364e2
        VMCFG   1, 0x000b0000
        VMCFG   2, 0x000359c6
        VMCFG   3, 0x000b0000
        VMCFG   4, 0x000471c9
        li      a0, 1024
        li      a1, 0x50007
        VMAC    6, 0

# MAC BFLY4
        VMCFG   0, 0x00036421
        VMCFG   1, 0x000b0000
        VMCFG   2, 0x00035e9b
        VMCFG   3, 0x000b0000
        VMCFG   4, 0x3ff57a96
        VMCFG   5, 0x00b80a60
        li      a0, 32
        li      a1, 0x1110000
        VMAC    6, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC CMAC
        VMCFG   6, 0x0012000c
        VMCFG   0, 0x0004421b
        VMCFG   2, 0x000c535f
        VMCFG   4, 0x00116f57
        VMCFG   5, 0x00800f1c
        li      a0, 4
        li      a1, 0x3
        VMAC    0, 3

# MAC CMUL
        VMCFG   0, 0x000d7289
        VMCFG   1, 0x02680074
        VMCFG   2, 0x00046ed2
        VMCFG   4, 0x3ff84325
        li      a0, 2
        li      a1, 0x0
        VMAC    1, 0

# MAC BFLY4
        VMCFG   0, 0x000356b1
        VMCFG   1, 0x00090000
        VMCFG   2, 0x000367fc
        VMCFG   3, 0x00090000
        VMCFG   4, 0x3ff4732b
        li      a0, 32
        li      a1, 0xc00002
        VMAC    6, 0

# MAC CMAC
        VMCFG   6, 0x00120010
        VMCFG   0, 0x000275c7
        VMCFG   1, 0x00050000
        VMCFG   2, 0x00144e72
        VMCFG   4, 0x00045459
        li      a0, 100
        li      a1, 0x1
        VMAC    0, 3

# ALU CORR
        VCFG    6, 0x00130040
        VCFG    7, 0x0068eea0
        VCFG    0, 0x00053d4a
        VCFG    1, 0x035c0b6c
        VCFG    4, 0x000112d2
        VCFG    5, 0x020402a0
        li      a0, 250
        li      a1, 0x0
        VALU    0, 3

# MAC BFLY4
        VMCFG   0, 0x00035767
        VMCFG   1, 0x00070000
        VMCFG   2, 0x000346a0
        VMCFG   3, 0x00070000
        VMCFG   4, 0x000d730f
        VMCFG   5, 0x029400b4
        li      a0, 6
        li      a1, 0x320003
        VMAC    6, 1

# MAC BFLY4
        VMCFG   0, 0x00035d15
        VMCFG   1, 0x00050000
        VMCFG   2, 0x000377a1
        VMCFG   3, 0x00050000
        VMCFG   4, 0x000c6c16
        li      a0, 6
        li      a1, 0x4c0007
        VMAC    6, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMUL
        VMCFG   0, 0x00046cc5
        VMCFG   2, 0x3ff448d1
        VMCFG   4, 0x00047701
        li      a0, 3
        li      a1, 0x0
        VMAC    1, 1

# Results out
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
1:      lw      t1, 0(t0)
        andi    t1, t1, 3
        bnez    t1, 1b
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
2:      lw      t1, 0(t0)
        andi    t1, t1, 3
        bnez    t1, 2b
        csrci   mstatus, 8
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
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

# Clear the MAC fault; step over an instruction that trapped
handler:
        csrr    s9, mcause
        bltz    s9, 1f
        csrr    s10, mepc
        addi    s10, s10, 4
        csrw    mepc, s10
1:      li      s10, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      s11, MBP_VSEQ_CTRL_CLEAR
        sw      s11, 0(s10)
        li      s10, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      s11, 0(s10)
        mret
