# ============================================================================
# top_mac_bfly4_random_1.S  Random MAC and ALU code, made by gen_top_mac_random.py (seed 21)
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

# ALU MIN
        VCFG    0, 0x0005269f
        VCFG    1, 0x037005fc
        VCFG    2, 0x000017ba
        VCFG    4, 0x00043074
        li      a0, 7
        li      a1, 0x0
        VALU    5, 2

# ALU MAX
        VCFG    0, 0x3ff83f76
        VCFG    2, 0x00022841
        VCFG    3, 0x00010000
        VCFG    4, 0x00041d6c
        li      a0, 5
        li      a1, 0x0
        VALU    4, 2

# ALU MAX
        VCFG    0, 0x00023f54
        VCFG    1, 0x000b0000
        VCFG    2, 0x000204ec
        VCFG    3, 0x00060000
        VCFG    4, 0x3ff41da2
        li      a0, 4
        li      a1, 0x3
        VALU    4, 2

# MAC CMUL
        VMCFG   0, 0x00047876
        VMCFG   2, 0x000057fe
        VMCFG   4, 0x3ff44d79
        li      a0, 7
        li      a1, 0x0
        VMAC    1, 1

# MAC BFLY4
        VMCFG   0, 0x00037900
        VMCFG   1, 0x00030000
        VMCFG   2, 0x0003440c
        VMCFG   3, 0x00030000
        VMCFG   4, 0x3ffc6a60
        li      a0, 16
        li      a1, 0x900007
        VMAC    6, 1

# MAC MAG2
        VMCFG   6, 0x000d000c
        VMCFG   0, 0x00045c67
        VMCFG   4, 0x00044cbb
        li      a0, 16
        li      a1, 0x4
        VMAC    2, 0

# MAC BFLY
        VMCFG   0, 0x00185970
        VMCFG   2, 0x3ffc6fae
        VMCFG   4, 0x3ff542fc
        VMCFG   5, 0x027000f4
        li      a0, 512
        li      a1, 0x18e0003
        VMAC    4, 1

# MAC BFLY4
        VMCFG   0, 0x00036d72
        VMCFG   1, 0x00070000
        VMCFG   2, 0x00037371
        VMCFG   3, 0x00070000
        VMCFG   4, 0x00045e56
        li      a0, 100
        li      a1, 0xce0005
        VMAC    6, 1

# MAC BFLY
        VMCFG   0, 0x001847e7
        VMCFG   2, 0x3ff86cf2
        VMCFG   4, 0x00145790
        li      a0, 64
        li      a1, 0xe60001
        VMAC    4, 1

# ALU SUB
        VCFG    0, 0x00102bef
        VCFG    2, 0x00081e64
        VCFG    4, 0x3ff40863
        li      a0, 250
        li      a1, 0x0
        VALU    3, 2

# MAC BFLY4
        VMCFG   0, 0x000372e6
        VMCFG   1, 0x00040000
        VMCFG   2, 0x0003559c
        VMCFG   3, 0x00040000
        VMCFG   4, 0x00046c03
        li      a0, 64
        li      a1, 0x13f0003
        VMAC    6, 0

# MAC BFLY4
        VMCFG   0, 0x00037a4e
        VMCFG   1, 0x00020000
        VMCFG   2, 0x00034822
        VMCFG   3, 0x00020000
        VMCFG   4, 0x000c6665
        li      a0, 4
        li      a1, 0x10b0003
        VMAC    6, 1

# MAC BFLY4
        VMCFG   0, 0x000368b7
        VMCFG   1, 0x00080000
        VMCFG   2, 0x0003732a
        VMCFG   3, 0x00080000
        VMCFG   4, 0x000c56e2
        li      a0, 16
        li      a1, 0x11f0007
        VMAC    6, 0
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC BFLY
        VMCFG   0, 0x3ffd64d9
        VMCFG   1, 0x027c0308
        VMCFG   2, 0x3ff84bd7
        VMCFG   4, 0x000d7906
        VMCFG   5, 0x033406e8
        li      a0, 2
        li      a1, 0xf50007
        VMAC    4, 0

# MAC BFLY4
        VMCFG   0, 0x00036292
        VMCFG   1, 0x00030000
        VMCFG   2, 0x00034df1
        VMCFG   3, 0x00030000
        VMCFG   4, 0x000d5eff
        VMCFG   5, 0x02080d08
        li      a0, 64
        li      a1, 0x120007
        VMAC    6, 0

# MAC SEARCH
        VMCFG   0, 0x00026324
        VMCFG   1, 0x00030000
        li      a0, 7
        li      a1, 0xce95d387
        VMAC    3, 1

# ALU ADD
        VCFG    0, 0x000112a5
        VCFG    1, 0x03340284
        VCFG    2, 0x00023803
        VCFG    3, 0x00090000
        VCFG    4, 0x00082d8d
        li      a0, 4
        li      a1, 0x3
        VALU    2, 2
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU CORR
        VCFG    6, 0x000b0080
        VCFG    7, 0x005e55a6
        VCFG    0, 0x00041e20
        VCFG    4, 0x000c01c7
        li      a0, 100
        li      a1, 0x0
        VALU    0, 19

# MAC BFLY4
        VMCFG   0, 0x000340cc
        VMCFG   1, 0x000b0000
        VMCFG   2, 0x00035c09
        VMCFG   3, 0x000b0000
        VMCFG   4, 0x000d6a94
        VMCFG   5, 0x03f00894
        li      a0, 32
        li      a1, 0xb10005
        VMAC    6, 0

# MAC BFLY
        VMCFG   0, 0x3ff85b97
        VMCFG   2, 0x3ffd4eaf
        VMCFG   3, 0x00380e94
        VMCFG   4, 0x3ff476bf
        li      a0, 512
        li      a1, 0x19f0003
        VMAC    4, 0

# MAC BFLY4
        VMCFG   0, 0x00035fd4
        VMCFG   1, 0x00090000
        VMCFG   2, 0x0003661a
        VMCFG   3, 0x00090000
        VMCFG   4, 0x000d7df9
        VMCFG   5, 0x01c40d38
        li      a0, 64
        li      a1, 0x1b20003
        VMAC    6, 0

# ALU MIN
        VCFG    0, 0x3ffc3e16
        VCFG    2, 0x00041701
        VCFG    4, 0x3ff8048d
        li      a0, 33
        li      a1, 0x0
        VALU    5, 2

# MAC BFLY4
        VMCFG   0, 0x00034bda
        VMCFG   1, 0x00020000
        VMCFG   2, 0x0003643b
        VMCFG   3, 0x00020000
        VMCFG   4, 0x00145b56
        li      a0, 32
        li      a1, 0x1ee0008
        VMAC    6, 0

# MAC BFLY
        VMCFG   0, 0x00087aa9
        VMCFG   2, 0x000467f5
        VMCFG   4, 0x000d44a6
        VMCFG   5, 0x035c043c
        li      a0, 3
        li      a1, 0x7f0007
        VMAC    4, 0

# MAC COPY
        VMCFG   0, 0x3ffc6bc8
        VMCFG   4, 0x000241d9
        VMCFG   5, 0x00050000
        li      a0, 4
        li      a1, 0x83bbb3b
        VMAC    5, 0

# ALU CORR
        VCFG    6, 0x001c0004
        VCFG    7, 0x00899b5e
        VCFG    0, 0x3ffc3dd7
        VCFG    4, 0x00002bb4
        li      a0, 100
        li      a1, 0x0
        VALU    0, 16
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU MIN
        VCFG    0, 0x00043e8e
        VCFG    2, 0x3ff422c6
        VCFG    4, 0x000510be
        VCFG    5, 0x01540034
        li      a0, 100
        li      a1, 0x3
        VALU    5, 2

# MAC BFLY4
        VMCFG   0, 0x00036393
        VMCFG   1, 0x00050000
        VMCFG   2, 0x00035555
        VMCFG   3, 0x00050000
        VMCFG   4, 0x3ff44cf7
        li      a0, 32
        li      a1, 0xa10000
        VMAC    6, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU MIN
        VCFG    0, 0x3ff91eb0
        VCFG    1, 0x02540c9c
        VCFG    2, 0x00042cca
        VCFG    4, 0x3ffd0e37
        VCFG    5, 0x02e00c8c
        li      a0, 5
        li      a1, 0x0
        VALU    5, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMAC
        VMCFG   6, 0x001b0003
        VMCFG   0, 0x00017b8a
        VMCFG   1, 0x03f00a7c
        VMCFG   2, 0x000c61b5
        VMCFG   4, 0x00025f93
        VMCFG   5, 0x00020000
        li      a0, 250
        li      a1, 0x2
        VMAC    0, 3

# MAC BFLY4
        VMCFG   0, 0x00035366
        VMCFG   1, 0x00080000
        VMCFG   2, 0x00036f27
        VMCFG   3, 0x00080000
        VMCFG   4, 0x000c4ba4
        li      a0, 16
        li      a1, 0xed0007
        VMAC    6, 1

# MAC CMUL
        VMCFG   0, 0x00044103
        VMCFG   2, 0x000552df
        VMCFG   3, 0x02b40034
        VMCFG   4, 0x00006e68
        li      a0, 16
        li      a1, 0x0
        VMAC    1, 1

# MAC CMUL
        VMCFG   0, 0x000164c0
        VMCFG   1, 0x012c0498
        VMCFG   2, 0x000879bb
        VMCFG   4, 0x3ff95d2f
        VMCFG   5, 0x03500c84
        li      a0, 512
        li      a1, 0x0
        VMAC    1, 0

# MAC MAG2
        VMCFG   6, 0x00120000
        VMCFG   0, 0x001446c5
        li      a0, 5
        li      a1, 0x3
        VMAC    2, 1

# MAC BFLY4
        VMCFG   0, 0x00037f25
        VMCFG   1, 0x00030000
        VMCFG   2, 0x0003518d
        VMCFG   3, 0x00030000
        VMCFG   4, 0x0004638f
        li      a0, 64
        li      a1, 0x5e0000
        VMAC    6, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY4
        VMCFG   0, 0x00037ed3
        VMCFG   1, 0x00060000
        VMCFG   2, 0x00036a00
        VMCFG   3, 0x00060000
        VMCFG   4, 0x3ffc5452
        li      a0, 16
        li      a1, 0x1a30000
        VMAC    6, 0

# MAC BFLY4
        VMCFG   0, 0x000366d1
        VMCFG   1, 0x00070000
        VMCFG   2, 0x000340cf
        VMCFG   3, 0x00070000
        VMCFG   4, 0x0004758d
        li      a0, 6
        li      a1, 0x2c0005
        VMAC    6, 1

# ALU MIN
        VCFG    0, 0x000d14af
        VCFG    1, 0x01b00408
        VCFG    2, 0x3ff90d3f
        VCFG    3, 0x01900ca8
        VCFG    4, 0x000437cf
        li      a0, 4
        li      a1, 0x0
        VALU    5, 2

# MAC CMAC
        VMCFG   6, 0x001a0008
        VMCFG   0, 0x3ff85f94
        VMCFG   2, 0x00027557
        VMCFG   3, 0x00080000
        VMCFG   4, 0x00046048
        li      a0, 5
        li      a1, 0x1
        VMAC    0, 2

# ALU SUB
        VCFG    0, 0x00020cbf
        VCFG    1, 0x00060000
        VCFG    2, 0x0010187c
        VCFG    4, 0x000d3d1a
        VCFG    5, 0x02980c34
        li      a0, 2
        li      a1, 0x3
        VALU    3, 2

# MAC SEARCH
        VMCFG   0, 0x000251a2
        VMCFG   1, 0x00090000
        li      a0, 64
        li      a1, 0xbea4d8de
        VMAC    3, 0

# MAC MAG2
        VMCFG   6, 0x00140008
        VMCFG   0, 0x00105d72
        VMCFG   4, 0x00007873
        li      a0, 7
        li      a1, 0x1
        VMAC    2, 1

# ALU MAX
        VCFG    0, 0x00101d8d
        VCFG    2, 0x000c27f3
        VCFG    4, 0x000403b4
        li      a0, 512
        li      a1, 0x2
        VALU    4, 2

# ALU CORR
        VCFG    6, 0x000f0080
        VCFG    7, 0x00b2d3c9
        VCFG    0, 0x00000cb1
        VCFG    4, 0x0005231f
        VCFG    5, 0x03740310
        li      a0, 64
        li      a1, 0x0
        VALU    0, 3

# MAC SEARCH
        VMCFG   0, 0x000c7764
        li      a0, 250
        li      a1, 0xdb72fecd
        VMAC    3, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU MAX
        VCFG    0, 0x00042ab5
        VCFG    2, 0x00081579
        VCFG    4, 0x00043a16
        li      a0, 7
        li      a1, 0x1
        VALU    4, 2

# MAC BFLY4
        VMCFG   0, 0x00034157
        VMCFG   1, 0x00090000
        VMCFG   2, 0x0003754e
        VMCFG   3, 0x00090000
        VMCFG   4, 0x000d67de
        VMCFG   5, 0x02640614
        li      a0, 32
        li      a1, 0x1810006
        VMAC    6, 0
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC BFLY4
        VMCFG   0, 0x00037ac9
        VMCFG   1, 0x00080000
        VMCFG   2, 0x00035cd7
        VMCFG   3, 0x00080000
        VMCFG   4, 0x00154d3b
        VMCFG   5, 0x03500ba0
        li      a0, 4
        li      a1, 0x280005
        VMAC    6, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC BFLY
        VMCFG   0, 0x000c690d
        VMCFG   2, 0x3ffc4d2a
        VMCFG   4, 0x000c51bb
        li      a0, 3
        li      a1, 0x1970007
        VMAC    4, 1

# ALU CORR
        VCFG    6, 0x001b0004
        VCFG    7, 0x0057a93f
        VCFG    0, 0x00082a04
        VCFG    2, 0x000c090f
        VCFG    4, 0x000412e2
        li      a0, 100
        li      a1, 0x0
        VALU    0, 17

# ALU CORR
        VCFG    6, 0x00150005
        VCFG    7, 0x0086a6a4
        VCFG    0, 0x000508e3
        VCFG    1, 0x016c08bc
        VCFG    2, 0x00012aa9
        VCFG    3, 0x03400878
        VCFG    4, 0x00143ccb
        li      a0, 250
        li      a1, 0x0
        VALU    0, 17

# MAC BFLY4
        VMCFG   0, 0x00035098
        VMCFG   1, 0x00050000
        VMCFG   2, 0x00034561
        VMCFG   3, 0x00050000
        VMCFG   4, 0x000d78bc
        VMCFG   5, 0x02700658
        li      a0, 512
        li      a1, 0xe90003
        VMAC    6, 1

# ALU SUB
        VCFG    0, 0x000417d2
        VCFG    2, 0x3ff82d89
        VCFG    4, 0x3ffd0e7d
        VCFG    5, 0x03d40be0
        li      a0, 7
        li      a1, 0x2
        VALU    3, 2

# ALU CORR
        VCFG    6, 0x00140048
        VCFG    7, 0x0076c351
        VCFG    0, 0x000408a2
        VCFG    4, 0x0000319c
        li      a0, 33
        li      a1, 0x0
        VALU    0, 3

# ALU MAX
        VCFG    0, 0x0014252c
        VCFG    2, 0x00141734
        VCFG    4, 0x0004084a
        li      a0, 4
        li      a1, 0x0
        VALU    4, 2

# MAC BFLY4
        VMCFG   0, 0x000346f2
        VMCFG   1, 0x00070000
        VMCFG   2, 0x00036004
        VMCFG   3, 0x00070000
        VMCFG   4, 0x000c5ca3
        li      a0, 32
        li      a1, 0xf90005
        VMAC    6, 0

# ALU SUB
        VCFG    0, 0x00051abe
        VCFG    1, 0x01200a4c
        VCFG    2, 0x00000673
        VCFG    4, 0x3ffd2538
        VCFG    5, 0x03e00504
        li      a0, 7
        li      a1, 0x1
        VALU    3, 2

# ALU THR
        VCFG    0, 0x3ffc16a1
        VCFG    4, 0x3ff435df
        li      a0, 250
        li      a1, 0x131ea
        VALU    6, 0

# MAC MAG2
        VMCFG   6, 0x001d0040
        VMCFG   0, 0x3ffc64f6
        VMCFG   4, 0x3ff4418c
        li      a0, 7
        li      a1, 0x4
        VMAC    2, 1

# MAC CMUL
        VMCFG   0, 0x0000774a
        VMCFG   2, 0x0002415b
        VMCFG   3, 0x00090000
        VMCFG   4, 0x00055627
        VMCFG   5, 0x036c0518
        li      a0, 33
        li      a1, 0x0
        VMAC    1, 0

# MAC COPY
        VMCFG   0, 0x000147c7
        VMCFG   1, 0x02c40714
        VMCFG   4, 0x3ff87b71
        li      a0, 7
        li      a1, 0x5423a5f4
        VMAC    5, 1

# MAC MAG2
        VMCFG   6, 0x001f0008
        VMCFG   0, 0x00107958
        VMCFG   4, 0x00106c4d
        li      a0, 4096
        li      a1, 0x0
        VMAC    2, 3

# MAC MAG2
        VMCFG   6, 0x00170004
        VMCFG   0, 0x0004458d
        VMCFG   4, 0x00045c6c
        li      a0, 100
        li      a1, 0x2
        VMAC    2, 0

# MAC BFLY4
        VMCFG   0, 0x00034e2f
        VMCFG   1, 0x00030000
        VMCFG   2, 0x00037089
        VMCFG   3, 0x00030000
        VMCFG   4, 0x3ff56cd2
        VMCFG   5, 0x039c0adc
        li      a0, 4
        li      a1, 0xa20006
        VMAC    6, 0

# MAC BFLY4
        VMCFG   0, 0x0003441f
        VMCFG   1, 0x00070000
        VMCFG   2, 0x0003764e
        VMCFG   3, 0x00070000
        VMCFG   4, 0x3ffc5311
        li      a0, 100
        li      a1, 0x3b0000
        VMAC    6, 0

# MAC SEARCH
        VMCFG   0, 0x0001770c
        VMCFG   1, 0x005406f0
        li      a0, 100
        li      a1, 0x6bf8fd92
        VMAC    3, 0

# MAC BFLY4
        VMCFG   0, 0x000352e3
        VMCFG   1, 0x000a0000
        VMCFG   2, 0x0003712c
        VMCFG   3, 0x000a0000
        VMCFG   4, 0x3ffd6dde
        VMCFG   5, 0x021c0c2c
        li      a0, 32
        li      a1, 0x1660008
        VMAC    6, 1

# MAC CMAC
        VMCFG   6, 0x00100040
        VMCFG   0, 0x00026662
        VMCFG   1, 0x00010000
        VMCFG   2, 0x00024eac
        VMCFG   3, 0x00030000
        VMCFG   4, 0x3ff47e47
        li      a0, 16
        li      a1, 0x2
        VMAC    0, 3

# MAC BFLY4
        VMCFG   0, 0x000366de
        VMCFG   1, 0x00030000
        VMCFG   2, 0x00035bab
        VMCFG   3, 0x00030000
        VMCFG   4, 0x000c4f58
        li      a0, 8
        li      a1, 0x17e0004
        VMAC    6, 0

# ALU MAX
        VCFG    0, 0x00041dc4
        VCFG    2, 0x000438da
        VCFG    4, 0x000c263b
        li      a0, 7
        li      a1, 0x3
        VALU    4, 2

# MAC BFLY4
        VMCFG   0, 0x000373f9
        VMCFG   1, 0x00090000
        VMCFG   2, 0x000369a3
        VMCFG   3, 0x00090000
        VMCFG   4, 0x3ff553c4
        VMCFG   5, 0x00dc0318
        li      a0, 250
        li      a1, 0x1cd0007
        VMAC    6, 1

# MAC BFLY
        VMCFG   0, 0x3ff843fe
        VMCFG   2, 0x00087e07
        VMCFG   4, 0x00046e96
        li      a0, 100
        li      a1, 0x640007
        VMAC    4, 0

# MAC MAG2
        VMCFG   6, 0x00120008
        VMCFG   0, 0x000457e7
        VMCFG   4, 0x000245e5
        VMCFG   5, 0x00060000
        li      a0, 4096
        li      a1, 0x3
        VMAC    2, 1

# MAC BFLY4
        VMCFG   0, 0x00037fb7
        VMCFG   1, 0x00050000
        VMCFG   2, 0x000345bc
        VMCFG   3, 0x00050000
        VMCFG   4, 0x00046168
        li      a0, 16
        li      a1, 0xa60005
        VMAC    6, 1

# MAC SEARCH
        VMCFG   0, 0x000447d6
        li      a0, 4
        li      a1, 0x99f4af01
        VMAC    3, 1

# MAC BFLY4
        VMCFG   0, 0x00036976
        VMCFG   1, 0x000b0000
        VMCFG   2, 0x00035383
        VMCFG   3, 0x000b0000
        VMCFG   4, 0x3ffc7e80
        li      a0, 2
        li      a1, 0x1de0006
        VMAC    6, 1

# MAC BFLY4
        VMCFG   0, 0x000369c0
        VMCFG   1, 0x00090000
        VMCFG   2, 0x00035cc5
        VMCFG   3, 0x00090000
        VMCFG   4, 0x00144dce
        li      a0, 4
        li      a1, 0x210001
        VMAC    6, 1

# MAC CMAC
        VMCFG   6, 0x00170008
        VMCFG   0, 0x3ff85723
        VMCFG   2, 0x3ff8409f
        VMCFG   4, 0x00086a64
        li      a0, 64
        li      a1, 0x1
        VMAC    0, 3

# ALU CORR
        VCFG    6, 0x00000040
        VCFG    7, 0x00fc2f9f
        VCFG    0, 0x00043fbd
        VCFG    4, 0x001022e1
        li      a0, 33
        li      a1, 0x0
        VALU    0, 19
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU MIN
        VCFG    0, 0x00143989
        VCFG    2, 0x00150422
        VCFG    3, 0x01f403a8
        VCFG    4, 0x00041df8
        li      a0, 3
        li      a1, 0x1
        VALU    5, 2

# MAC BFLY
        VMCFG   0, 0x3ff87fc8
        VMCFG   2, 0x000454ae
        VMCFG   4, 0x000c42bb
        li      a0, 250
        li      a1, 0x1130005
        VMAC    4, 0

# ALU SUB
        VCFG    0, 0x3ff8279f
        VCFG    2, 0x00100ea3
        VCFG    4, 0x3ff410a6
        li      a0, 64
        li      a1, 0x0
        VALU    3, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU CORR
        VCFG    6, 0x001a0005
        VCFG    7, 0x000ef17d
        VCFG    0, 0x000c39bf
        VCFG    2, 0x00020b01
        VCFG    3, 0x00040000
        VCFG    4, 0x000417bf
        li      a0, 250
        li      a1, 0x0
        VALU    0, 17

# MAC BFLY4
        VMCFG   0, 0x0003426c
        VMCFG   1, 0x00070000
        VMCFG   2, 0x00037591
        VMCFG   3, 0x00070000
        VMCFG   4, 0x00146548
        li      a0, 32
        li      a1, 0x1120004
        VMAC    6, 0

# ALU MAX
        VCFG    0, 0x00002e76
        VCFG    2, 0x00041330
        VCFG    4, 0x00050405
        VCFG    5, 0x03fc039c
        li      a0, 2
        li      a1, 0x3
        VALU    4, 2

# MAC BFLY4
        VMCFG   0, 0x00035208
        VMCFG   1, 0x00020000
        VMCFG   2, 0x00034067
        VMCFG   3, 0x00020000
        VMCFG   4, 0x00047959
        li      a0, 250
        li      a1, 0x1110006
        VMAC    6, 1

# ALU CORR
        VCFG    6, 0x00160002
        VCFG    7, 0x007724e7
        VCFG    0, 0x00011343
        VCFG    1, 0x01000254
        VCFG    2, 0x3ff83386
        VCFG    4, 0x0004071e
        li      a0, 4
        li      a1, 0x0
        VALU    0, 17

# ALU THR
        VCFG    0, 0x00042406
        VCFG    4, 0x000235ca
        VCFG    5, 0x00030000
        li      a0, 512
        li      a1, 0x185f9
        VALU    6, 0

# MAC BFLY4
        VMCFG   0, 0x00036bfc
        VMCFG   1, 0x00030000
        VMCFG   2, 0x00034afa
        VMCFG   3, 0x00030000
        VMCFG   4, 0x00047d91
        li      a0, 250
        li      a1, 0x110002
        VMAC    6, 0

# MAC MAG2
        VMCFG   6, 0x00110000
        VMCFG   0, 0x00056bc1
        VMCFG   1, 0x02e40ac8
        li      a0, 2
        li      a1, 0x1
        VMAC    2, 2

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
