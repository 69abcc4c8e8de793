# ============================================================================
# top_mac_random_3.S  Random MAC and ALU code, made by gen_top_mac_random.py (seed 3)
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

# MAC CMAC
        VMCFG   6, 0x001f0000
        VMCFG   0, 0x001478ee
        VMCFG   2, 0x000449e8
        li      a0, 16
        li      a1, 0x4
        VMAC    0, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMUL
        VMCFG   0, 0x3ffc4a0a
        VMCFG   2, 0x00047c16
        VMCFG   4, 0x00145c5b
        li      a0, 7
        li      a1, 0x0
        VMAC    1, 0

# MAC MAG2
        VMCFG   6, 0x00190003
        VMCFG   0, 0x00024a13
        VMCFG   1, 0x000a0000
        VMCFG   4, 0x00025443
        VMCFG   5, 0x000a0000
        li      a0, 512
        li      a1, 0x2
        VMAC    2, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC COPY
        VMCFG   0, 0x00047bd0
        VMCFG   4, 0x00116aab
        VMCFG   5, 0x01400978
        li      a0, 7
        li      a1, 0xf81f60c
        VMAC    5, 1

# MAC SEARCH
        VMCFG   0, 0x00026434
        VMCFG   1, 0x000a0000
        li      a0, 100
        li      a1, 0x608d9499
        VMAC    3, 0

# ALU CORR
        VCFG    6, 0x00060080
        VCFG    7, 0x00526c5c
        VCFG    0, 0x0000172e
        VCFG    4, 0x0004328e
        li      a0, 4
        li      a1, 0x0
        VALU    0, 19

# MAC CMAC
        VMCFG   6, 0x0012000c
        VMCFG   0, 0x000d5e30
        VMCFG   1, 0x01680ce8
        VMCFG   2, 0x00026426
        VMCFG   3, 0x00060000
        VMCFG   4, 0x001478ad
        li      a0, 3
        li      a1, 0x2
        VMAC    0, 0

# MAC BFLY
        VMCFG   0, 0x3ffc7de6
        VMCFG   2, 0x3ffc571b
        VMCFG   4, 0x0004693f
        li      a0, 2
        li      a1, 0xcc0002
        VMAC    4, 1

# MAC CMAC
        VMCFG   6, 0x001c0000
        VMCFG   0, 0x00045f64
        VMCFG   2, 0x00044998
        li      a0, 5
        li      a1, 0x1
        VMAC    0, 0

# ALU SUB
        VCFG    0, 0x000201f6
        VCFG    1, 0x00080000
        VCFG    2, 0x000823e9
        VCFG    4, 0x0004157b
        li      a0, 100
        li      a1, 0x2
        VALU    3, 2

# MAC BFLY
        VMCFG   0, 0x3ffc6d89
        VMCFG   2, 0x0004400e
        VMCFG   4, 0x0004717a
        li      a0, 100
        li      a1, 0x1150000
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x000c49bb
        VMCFG   2, 0x3ff966f6
        VMCFG   3, 0x03f80540
        VMCFG   4, 0x00057b7a
        VMCFG   5, 0x00080b74
        li      a0, 33
        li      a1, 0x1420002
        VMAC    4, 1

# MAC BFLY
        VMCFG   0, 0x00185a14
        VMCFG   2, 0x000c4d62
        VMCFG   4, 0x001578d5
        VMCFG   5, 0x00f00890
        li      a0, 250
        li      a1, 0x1b90000
        VMAC    4, 1

# ALU DESCR
        VCFG    7, 0x005fcde9
        VCFG    0, 0x00140863
        VCFG    4, 0x00023c0b
        VCFG    5, 0x000c0000
        li      a0, 2
        li      a1, 0x0
        VALU    1, 0

# ALU ADD
        VCFG    0, 0x000222f0
        VCFG    1, 0x00010000
        VCFG    2, 0x00003c06
        VCFG    4, 0x0005020a
        VCFG    5, 0x02bc01f0
        li      a0, 512
        li      a1, 0x3
        VALU    2, 2

# MAC CMAC
        VMCFG   6, 0x001c0010
        VMCFG   0, 0x001471f4
        VMCFG   2, 0x3ff465c6
        VMCFG   4, 0x000855c0
        li      a0, 3
        li      a1, 0x4
        VMAC    0, 1

# MAC BFLY
        VMCFG   0, 0x000c7d35
        VMCFG   2, 0x00186d49
        VMCFG   4, 0x3ff45f7a
        li      a0, 100
        li      a1, 0x1ac0005
        VMAC    4, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC COPY
        VMCFG   0, 0x000d53c2
        VMCFG   1, 0x030c032c
        VMCFG   4, 0x3ffc676f
        li      a0, 33
        li      a1, 0xdbacc8f7
        VMAC    5, 0

# MAC SEARCH
        VMCFG   0, 0x0002666b
        VMCFG   1, 0x00070000
        li      a0, 100
        li      a1, 0x4ea67324
        VMAC    3, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC COPY
        VMCFG   0, 0x000060e3
        VMCFG   4, 0x00044cce
        li      a0, 512
        li      a1, 0x34ac7eb9
        VMAC    5, 0

# MAC CMAC
        VMCFG   6, 0x00140002
        VMCFG   0, 0x0002412d
        VMCFG   1, 0x000c0000
        VMCFG   2, 0x000c556e
        VMCFG   4, 0x3ffc75dd
        li      a0, 250
        li      a1, 0x1
        VMAC    0, 0

# MAC CMAC
        VMCFG   6, 0x001a0004
        VMCFG   0, 0x00024c26
        VMCFG   1, 0x00070000
        VMCFG   2, 0x00087fad
        VMCFG   4, 0x00146a33
        li      a0, 7
        li      a1, 0x4
        VMAC    0, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU SUB
        VCFG    0, 0x3ffc3e69
        VCFG    2, 0x0001030e
        VCFG    3, 0x022001b4
        VCFG    4, 0x001413a0
        li      a0, 7
        li      a1, 0x2
        VALU    3, 2

# MAC CMUL
        VMCFG   0, 0x000465bb
        VMCFG   2, 0x00004e89
        VMCFG   4, 0x00025a9b
        VMCFG   5, 0x00030000
        li      a0, 100
        li      a1, 0x0
        VMAC    1, 0

# ALU CORR
        VCFG    6, 0x00040002
        VCFG    7, 0x002e658a
        VCFG    0, 0x00143c8a
        VCFG    2, 0x000c28aa
        VCFG    4, 0x00041158
        li      a0, 33
        li      a1, 0x0
        VALU    0, 17

# MAC COPY
        VMCFG   0, 0x000264d9
        VMCFG   1, 0x00020000
        VMCFG   4, 0x000559cb
        VMCFG   5, 0x00e80904
        li      a0, 16
        li      a1, 0xc58ecfcb
        VMAC    5, 0

# MAC BFLY
        VMCFG   0, 0x00084573
        VMCFG   2, 0x3ffd7714
        VMCFG   3, 0x020405e8
        VMCFG   4, 0x00046e3c
        li      a0, 250
        li      a1, 0x950002
        VMAC    4, 0

# MAC SEARCH
        VMCFG   0, 0x3ff47618
        li      a0, 64
        li      a1, 0xaaea8eb4
        VMAC    3, 0

# MAC COPY
        VMCFG   0, 0x00044e37
        VMCFG   4, 0x000264e2
        VMCFG   5, 0x000b0000
        li      a0, 64
        li      a1, 0xc83b1b40
        VMAC    5, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC CMAC
        VMCFG   6, 0x001d0008
        VMCFG   0, 0x00044293
        VMCFG   2, 0x3ff47116
        VMCFG   4, 0x3ffc5690
        li      a0, 64
        li      a1, 0x0
        VMAC    0, 1

# MAC CMAC
        VMCFG   6, 0x000e0005
        VMCFG   0, 0x00045d81
        VMCFG   2, 0x00117149
        VMCFG   3, 0x0144005c
        VMCFG   4, 0x3ff84e07
        li      a0, 3
        li      a1, 0x1
        VMAC    0, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC BFLY
        VMCFG   0, 0x3ff86497
        VMCFG   2, 0x000c5517
        VMCFG   4, 0x000d7877
        VMCFG   5, 0x02600674
        li      a0, 8
        li      a1, 0x20003
        VMAC    4, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMAC
        VMCFG   6, 0x00180000
        VMCFG   0, 0x00084ce7
        VMCFG   2, 0x00026701
        VMCFG   3, 0x00010000
        li      a0, 4
        li      a1, 0x3
        VMAC    0, 3

# MAC CMAC
        VMCFG   6, 0x000f0004
        VMCFG   0, 0x001176c0
        VMCFG   1, 0x033804cc
        VMCFG   2, 0x000d5d1d
        VMCFG   3, 0x00280d08
        VMCFG   4, 0x3ffc4a25
        li      a0, 100
        li      a1, 0x4
        VMAC    0, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU SUB
        VCFG    0, 0x0005019d
        VCFG    1, 0x03dc00dc
        VCFG    2, 0x3ffc266c
        VCFG    4, 0x00103ae1
        li      a0, 250
        li      a1, 0x0
        VALU    3, 2

# MAC BFLY
        VMCFG   0, 0x000d696b
        VMCFG   1, 0x019808c0
        VMCFG   2, 0x3ffc7ce3
        VMCFG   4, 0x000c4c58
        li      a0, 100
        li      a1, 0x12c0001
        VMAC    4, 1

# MAC MAG2
        VMCFG   6, 0x001b0008
        VMCFG   0, 0x3ff46c60
        VMCFG   4, 0x000454ec
        li      a0, 33
        li      a1, 0x2
        VMAC    2, 3
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC CMAC
        VMCFG   6, 0x000d0010
        VMCFG   0, 0x3ffc700d
        VMCFG   2, 0x00024ad4
        VMCFG   3, 0x00020000
        VMCFG   4, 0x00046e69
        li      a0, 100
        li      a1, 0x3
        VMAC    0, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMUL
        VMCFG   0, 0x000256ae
        VMCFG   1, 0x00050000
        VMCFG   2, 0x001568b9
        VMCFG   3, 0x022006b4
        VMCFG   4, 0x3ff44a34
        li      a0, 4096
        li      a1, 0x0
        VMAC    1, 0

# MAC CMAC
        VMCFG   6, 0x000c0010
        VMCFG   0, 0x00025720
        VMCFG   1, 0x00070000
        VMCFG   2, 0x0000737b
        VMCFG   4, 0x00004b12
        li      a0, 2
        li      a1, 0x0
        VMAC    0, 2

# MAC COPY
        VMCFG   0, 0x00027993
        VMCFG   1, 0x00080000
        VMCFG   4, 0x00045aee
        li      a0, 100
        li      a1, 0x34bb990c
        VMAC    5, 0

# ALU SUB
        VCFG    0, 0x0005357d
        VCFG    1, 0x02b003c4
        VCFG    2, 0x000c06f8
        VCFG    4, 0x000915ee
        VCFG    5, 0x02ec037c
        li      a0, 250
        li      a1, 0x1
        VALU    3, 2

# MAC COPY
        VMCFG   0, 0x3ff4711e
        VMCFG   4, 0x00054e75
        VMCFG   5, 0x017c0e44
        li      a0, 16
        li      a1, 0xfbaa0e2e
        VMAC    5, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC MAG2
        VMCFG   6, 0x001b0003
        VMCFG   0, 0x000d4215
        VMCFG   1, 0x009c01a4
        VMCFG   4, 0x3ff951a5
        VMCFG   5, 0x01cc013c
        li      a0, 512
        li      a1, 0x3
        VMAC    2, 3
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC SEARCH
        VMCFG   0, 0x0014671f
        li      a0, 16
        li      a1, 0x795eb9ff
        VMAC    3, 0

# MAC SEARCH
        VMCFG   0, 0x00046075
        li      a0, 8
        li      a1, 0xee1d032f
        VMAC    3, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY
        VMCFG   0, 0x00094713
        VMCFG   1, 0x01c00568
        VMCFG   2, 0x00047300
        VMCFG   4, 0x001467e9
        li      a0, 33
        li      a1, 0x230005
        VMAC    4, 1

# ALU CORR
        VCFG    6, 0x000f0002
        VCFG    7, 0x00be6065
        VCFG    0, 0x3ff83acc
        VCFG    4, 0x000c2088
        li      a0, 2
        li      a1, 0x0
        VALU    0, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x00044340
        VMCFG   2, 0x000c5e36
        VMCFG   4, 0x001567cc
        VMCFG   5, 0x0118073c
        li      a0, 100
        li      a1, 0xae0005
        VMAC    4, 1

# MAC BFLY
        VMCFG   0, 0x3ffc50fa
        VMCFG   2, 0x3ff863b6
        VMCFG   4, 0x00157e5b
        VMCFG   5, 0x03380b58
        li      a0, 2
        li      a1, 0xec0007
        VMAC    4, 0

# ALU CORR
        VCFG    6, 0x000c0048
        VCFG    7, 0x0058867b
        VCFG    0, 0x3ff9079b
        VCFG    1, 0x03cc0658
        VCFG    4, 0x00023a22
        VCFG    5, 0x00010000
        li      a0, 64
        li      a1, 0x0
        VALU    0, 19

# MAC SEARCH
        VMCFG   0, 0x0002728b
        VMCFG   1, 0x00040000
        li      a0, 16
        li      a1, 0xe63d086d
        VMAC    3, 0

# MAC SEARCH
        VMCFG   0, 0x00024ec6
        VMCFG   1, 0x00080000
        li      a0, 2
        li      a1, 0xb12a6a6b
        VMAC    3, 0

# ALU MAX
        VCFG    0, 0x00040ef4
        VCFG    2, 0x00003045
        VCFG    4, 0x000225a3
        VCFG    5, 0x00030000
        li      a0, 4
        li      a1, 0x1
        VALU    4, 2

# ALU CORR
        VCFG    6, 0x00060005
        VCFG    7, 0x002e8918
        VCFG    0, 0x000c1357
        VCFG    4, 0x0002240f
        VCFG    5, 0x00050000
        li      a0, 4
        li      a1, 0x0
        VALU    0, 16

# ALU CORR
        VCFG    6, 0x00160001
        VCFG    7, 0x00e51ef4
        VCFG    0, 0x3ffc0f20
        VCFG    4, 0x00022e28
        VCFG    5, 0x00090000
        li      a0, 4
        li      a1, 0x0
        VALU    0, 16

# MAC COPY
        VMCFG   0, 0x000c75be
        VMCFG   4, 0x0005550f
        VMCFG   5, 0x028c0440
        li      a0, 64
        li      a1, 0x33512493
        VMAC    5, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMUL
        VMCFG   0, 0x3ff44bf9
        VMCFG   2, 0x000c52f5
        VMCFG   4, 0x3ff47e1e
        li      a0, 2
        li      a1, 0x0
        VMAC    1, 0

# MAC BFLY
        VMCFG   0, 0x00185aec
        VMCFG   2, 0x3ff87985
        VMCFG   4, 0x3ffd6c62
        VMCFG   5, 0x01c80bb4
        li      a0, 8
        li      a1, 0x16f0009
        VMAC    4, 0

# MAC CMUL
        VMCFG   0, 0x00045e21
        VMCFG   2, 0x00047237
        VMCFG   4, 0x00146951
        li      a0, 33
        li      a1, 0x0
        VMAC    1, 0
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC CMAC
        VMCFG   6, 0x001b000c
        VMCFG   0, 0x3ffc7061
        VMCFG   2, 0x00154740
        VMCFG   3, 0x018c0660
        VMCFG   4, 0x00006355
        li      a0, 5
        li      a1, 0x0
        VMAC    0, 2

# ALU ADD
        VCFG    0, 0x00081a42
        VCFG    2, 0x000830f1
        VCFG    4, 0x00020e38
        VCFG    5, 0x00090000
        li      a0, 3
        li      a1, 0x1
        VALU    2, 2

# MAC BFLY
        VMCFG   0, 0x3ff9520c
        VMCFG   1, 0x00c801e0
        VMCFG   2, 0x3ffc7dc8
        VMCFG   4, 0x00046c3f
        li      a0, 3
        li      a1, 0x1e60003
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU CORR
        VCFG    6, 0x00130048
        VCFG    7, 0x0018d782
        VCFG    0, 0x0004120f
        VCFG    4, 0x3ffc221c
        li      a0, 5
        li      a1, 0x0
        VALU    0, 19

# MAC BFLY
        VMCFG   0, 0x000862d4
        VMCFG   2, 0x000450d9
        VMCFG   4, 0x3ff472ba
        li      a0, 3
        li      a1, 0xe70006
        VMAC    4, 0
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU CORR
        VCFG    6, 0x00130004
        VCFG    7, 0x009688f3
        VCFG    0, 0x00023b5b
        VCFG    1, 0x00060000
        VCFG    4, 0x3ff52e7f
        VCFG    5, 0x03780b8c
        li      a0, 4096
        li      a1, 0x0
        VALU    0, 16

# ALU MIN
        VCFG    0, 0x000835e1
        VCFG    2, 0x001003d4
        VCFG    4, 0x00141cb5
        li      a0, 250
        li      a1, 0x3
        VALU    5, 2

# MAC BFLY
        VMCFG   0, 0x000d64b0
        VMCFG   1, 0x012c0400
        VMCFG   2, 0x3ff9485d
        VMCFG   3, 0x03e40570
        VMCFG   4, 0x000577c1
        VMCFG   5, 0x02700710
        li      a0, 5
        li      a1, 0xf20000
        VMAC    4, 1

# MAC BFLY
        VMCFG   0, 0x3ffc5d95
        VMCFG   2, 0x3ffd788f
        VMCFG   3, 0x026c0710
        VMCFG   4, 0x000547e6
        VMCFG   5, 0x03ac07d4
        li      a0, 250
        li      a1, 0xed0009
        VMAC    4, 1

# ALU CORR
        VCFG    6, 0x00160048
        VCFG    7, 0x009e7ccb
        VCFG    0, 0x000423ac
        VCFG    4, 0x3ffc149d
        li      a0, 5
        li      a1, 0x0
        VALU    0, 19

# ALU CORR
        VCFG    6, 0x0017000c
        VCFG    7, 0x00953308
        VCFG    0, 0x00010a27
        VCFG    1, 0x01a009f8
        VCFG    4, 0x001439b0
        li      a0, 33
        li      a1, 0x0
        VALU    0, 16

# ALU THR
        VCFG    0, 0x00142b38
        VCFG    4, 0x3ffc15ce
        li      a0, 4096
        li      a1, 0xb14
        VALU    6, 0

# ALU CORR
        VCFG    6, 0x001f0010
        VCFG    7, 0x0064f700
        VCFG    0, 0x3ff81bb3
        VCFG    4, 0x00023f6e
        VCFG    5, 0x000a0000
        li      a0, 8
        li      a1, 0x0
        VALU    0, 16

# MAC CMAC
        VMCFG   6, 0x001d0005
        VMCFG   0, 0x00005a0e
        VMCFG   2, 0x000d637c
        VMCFG   3, 0x00840360
        VMCFG   4, 0x3ff844b8
        li      a0, 64
        li      a1, 0x4
        VMAC    0, 3

# MAC SEARCH
        VMCFG   0, 0x00055e98
        VMCFG   1, 0x00cc0de4
        li      a0, 5
        li      a1, 0xbbc30463
        VMAC    3, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU MAX
        VCFG    0, 0x000c3441
        VCFG    2, 0x00101db3
        VCFG    4, 0x00000daf
        li      a0, 4
        li      a1, 0x0
        VALU    4, 2

# MAC BFLY
        VMCFG   0, 0x000c76c3
        VMCFG   2, 0x000856a3
        VMCFG   4, 0x3ffd63b4
        VMCFG   5, 0x02e0033c
        li      a0, 100
        li      a1, 0x2f0002
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU SUB
        VCFG    0, 0x3ff40528
        VCFG    2, 0x00051e47
        VCFG    3, 0x00a40e24
        VCFG    4, 0x00022c81
        VCFG    5, 0x000b0000
        li      a0, 4
        li      a1, 0x2
        VALU    3, 2

# MAC CMAC
        VMCFG   6, 0x00190003
        VMCFG   0, 0x3ffc7340
        VMCFG   2, 0x0002505f
        VMCFG   3, 0x00070000
        VMCFG   4, 0x00104a73
        li      a0, 2
        li      a1, 0x1
        VMAC    0, 3

# ALU MIN
        VCFG    0, 0x3ff93678
        VCFG    1, 0x00680650
        VCFG    2, 0x000417cc
        VCFG    4, 0x000502c6
        VCFG    5, 0x0340006c
        li      a0, 8
        li      a1, 0x1
        VALU    5, 2

# MAC BFLY
        VMCFG   0, 0x00055a1f
        VMCFG   1, 0x03a00800
        VMCFG   2, 0x0005780d
        VMCFG   3, 0x01300704
        VMCFG   4, 0x000c6561
        li      a0, 100
        li      a1, 0x1b40003
        VMAC    4, 0

# ALU MIN
        VCFG    0, 0x00022026
        VCFG    1, 0x00080000
        VCFG    2, 0x0002006d
        VCFG    3, 0x00080000
        VCFG    4, 0x000239c0
        VCFG    5, 0x00050000
        li      a0, 33
        li      a1, 0x3
        VALU    5, 2

# ALU SUB
        VCFG    0, 0x000433a3
        VCFG    2, 0x00081799
        VCFG    4, 0x00022471
        VCFG    5, 0x00090000
        li      a0, 7
        li      a1, 0x3
        VALU    3, 2

# ALU ADD
        VCFG    0, 0x000202be
        VCFG    1, 0x00080000
        VCFG    2, 0x3ffc2c82
        VCFG    4, 0x3ffc10ec
        li      a0, 64
        li      a1, 0x3
        VALU    2, 2

# ALU THR
        VCFG    0, 0x00003860
        VCFG    4, 0x3ff81f42
        li      a0, 512
        li      a1, 0xd283
        VALU    6, 0

# MAC CMAC
        VMCFG   6, 0x00180010
        VMCFG   0, 0x00146e78
        VMCFG   2, 0x3ff97a94
        VMCFG   3, 0x02480938
        VMCFG   4, 0x00044baa
        li      a0, 100
        li      a1, 0x1
        VMAC    0, 3

# MAC CMUL
        VMCFG   0, 0x3ff57a5e
        VMCFG   1, 0x00280a44
        VMCFG   2, 0x00045cd5
        VMCFG   4, 0x3ff86dd9
        li      a0, 5
        li      a1, 0x0
        VMAC    1, 1

# ALU MAX
        VCFG    0, 0x00013d33
        VCFG    1, 0x00c80d10
        VCFG    2, 0x001413b5
        VCFG    4, 0x00020960
        VCFG    5, 0x00040000
        li      a0, 512
        li      a1, 0x0
        VALU    4, 2

# ALU MAX
        VCFG    0, 0x00001d82
        VCFG    2, 0x00003e2c
        VCFG    4, 0x00042820
        li      a0, 4096
        li      a1, 0x1
        VALU    4, 2

# MAC SEARCH
        VMCFG   0, 0x00086717
        li      a0, 3
        li      a1, 0x34efb777
        VMAC    3, 1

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
