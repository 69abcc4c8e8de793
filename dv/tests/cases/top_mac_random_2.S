# ============================================================================
# top_mac_random_2.S  Random MAC and ALU code, made by gen_top_mac_random.py (seed 2)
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
        VMCFG   6, 0x000c0004
        VMCFG   0, 0x000478bd
        VMCFG   2, 0x00006366
        VMCFG   4, 0x00045881
        li      a0, 100
        li      a1, 0x1
        VMAC    0, 1

# MAC CMAC
        VMCFG   6, 0x00170004
        VMCFG   0, 0x0002514e
        VMCFG   1, 0x00010000
        VMCFG   2, 0x00044bf0
        VMCFG   4, 0x000579be
        VMCFG   5, 0x017c085c
        li      a0, 2
        li      a1, 0x1
        VMAC    0, 3
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMAC
        VMCFG   6, 0x00160003
        VMCFG   0, 0x00045872
        VMCFG   2, 0x3ff444e9
        VMCFG   4, 0x000862fd
        li      a0, 100
        li      a1, 0x3
        VMAC    0, 3

# MAC BFLY
        VMCFG   0, 0x3ff966c6
        VMCFG   1, 0x027406b4
        VMCFG   2, 0x0018447f
        VMCFG   4, 0x000572eb
        VMCFG   5, 0x01100294
        li      a0, 4
        li      a1, 0x14f0007
        VMAC    4, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU THR
        VCFG    0, 0x3ff40b83
        VCFG    4, 0x3ff9286a
        VCFG    5, 0x01240868
        li      a0, 3
        li      a1, 0x525c
        VALU    6, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMAC
        VMCFG   6, 0x00130001
        VMCFG   0, 0x000c5c28
        VMCFG   2, 0x00094ea0
        VMCFG   3, 0x02f00ce4
        VMCFG   4, 0x000461a3
        li      a0, 3
        li      a1, 0x0
        VMAC    0, 2

# MAC CMAC
        VMCFG   6, 0x00170010
        VMCFG   0, 0x00015207
        VMCFG   1, 0x0350019c
        VMCFG   2, 0x00014d18
        VMCFG   3, 0x00240cfc
        VMCFG   4, 0x00027ed3
        VMCFG   5, 0x00080000
        li      a0, 64
        li      a1, 0x2
        VMAC    0, 0

# ALU SUB
        VCFG    0, 0x000803b4
        VCFG    2, 0x3ff83ed2
        VCFG    4, 0x000213e5
        VCFG    5, 0x00070000
        li      a0, 7
        li      a1, 0x1
        VALU    3, 2

# ALU SUB
        VCFG    0, 0x00100161
        VCFG    2, 0x0010394d
        VCFG    4, 0x00101486
        li      a0, 5
        li      a1, 0x0
        VALU    3, 2

# MAC BFLY
        VMCFG   0, 0x0008684d
        VMCFG   2, 0x3ffc52b2
        VMCFG   4, 0x3ff47312
        li      a0, 512
        li      a1, 0x12f0007
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMAC
        VMCFG   6, 0x00150001
        VMCFG   0, 0x00105585
        VMCFG   2, 0x000474fe
        VMCFG   4, 0x3ff84313
        li      a0, 250
        li      a1, 0x3
        VMAC    0, 2

# MAC COPY
        VMCFG   0, 0x3ffc54a1
        VMCFG   4, 0x00047c43
        li      a0, 4
        li      a1, 0x3c04b8c7
        VMAC    5, 0

# MAC SEARCH
        VMCFG   0, 0x00005f1e
        li      a0, 16
        li      a1, 0xefc9998b
        VMAC    3, 0

# ALU MIN
        VCFG    0, 0x00002c3d
        VCFG    2, 0x0000305f
        VCFG    4, 0x00150a0d
        VCFG    5, 0x02ec0774
        li      a0, 512
        li      a1, 0x1
        VALU    5, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU CORR
        VCFG    6, 0x00110040
        VCFG    7, 0x00961300
        VCFG    0, 0x00103469
        VCFG    4, 0x00021f6d
        VCFG    5, 0x00070000
        li      a0, 3
        li      a1, 0x0
        VALU    0, 3

# MAC CMAC
        VMCFG   6, 0x000c0004
        VMCFG   0, 0x00025ab7
        VMCFG   1, 0x00080000
        VMCFG   2, 0x00147eba
        VMCFG   4, 0x00024b1f
        VMCFG   5, 0x000a0000
        li      a0, 4096
        li      a1, 0x3
        VMAC    0, 2
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC BFLY
        VMCFG   0, 0x3ff8700e
        VMCFG   2, 0x3ff9585d
        VMCFG   3, 0x036c061c
        VMCFG   4, 0x001546ea
        VMCFG   5, 0x02c804ec
        li      a0, 33
        li      a1, 0x12d0007
        VMAC    4, 1

# MAC SEARCH
        VMCFG   0, 0x00007c93
        li      a0, 8
        li      a1, 0xf2ca74e1
        VMAC    3, 0

# MAC CMUL
        VMCFG   0, 0x000c414f
        VMCFG   2, 0x001165cb
        VMCFG   3, 0x024c03b4
        VMCFG   4, 0x00057b9d
        VMCFG   5, 0x00e80acc
        li      a0, 64
        li      a1, 0x0
        VMAC    1, 0

# MAC COPY
        VMCFG   0, 0x000c6ec1
        VMCFG   4, 0x001056e8
        li      a0, 8
        li      a1, 0x7f61a499
        VMAC    5, 0

# MAC MAG2
        VMCFG   6, 0x00170040
        VMCFG   0, 0x001567a5
        VMCFG   1, 0x029c060c
        VMCFG   4, 0x3ffc78fb
        li      a0, 33
        li      a1, 0x1
        VMAC    2, 2

# ALU THR
        VCFG    0, 0x3ff82f7c
        VCFG    4, 0x3ffd17f9
        VCFG    5, 0x038807a0
        li      a0, 512
        li      a1, 0x4a69
        VALU    6, 0

# MAC CMAC
        VMCFG   6, 0x00110004
        VMCFG   0, 0x00005df7
        VMCFG   2, 0x00027c7a
        VMCFG   3, 0x00040000
        VMCFG   4, 0x001064d1
        li      a0, 2
        li      a1, 0x2
        VMAC    0, 2

# MAC MAG2
        VMCFG   6, 0x00140004
        VMCFG   0, 0x00095645
        VMCFG   1, 0x02dc03d4
        VMCFG   4, 0x000241f9
        VMCFG   5, 0x000b0000
        li      a0, 4096
        li      a1, 0x1
        VMAC    2, 3

# MAC CMUL
        VMCFG   0, 0x00045ad1
        VMCFG   2, 0x3ff44ca0
        VMCFG   4, 0x00057e25
        VMCFG   5, 0x03240c40
        li      a0, 7
        li      a1, 0x0
        VMAC    1, 0

# ALU CORR
        VCFG    6, 0x000a000c
        VCFG    7, 0x0086571d
        VCFG    0, 0x00042e71
        VCFG    2, 0x000433ca
        VCFG    4, 0x0000059a
        li      a0, 64
        li      a1, 0x0
        VALU    0, 17
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMUL
        VMCFG   0, 0x00044ac0
        VMCFG   2, 0x00005ee4
        VMCFG   4, 0x00027211
        VMCFG   5, 0x00040000
        li      a0, 5
        li      a1, 0x0
        VMAC    1, 1

# ALU ADD
        VCFG    0, 0x0008047a
        VCFG    2, 0x00043437
        VCFG    4, 0x00082376
        li      a0, 64
        li      a1, 0x2
        VALU    2, 2

# ALU CORR
        VCFG    6, 0x000a0080
        VCFG    7, 0x00d5541b
        VCFG    0, 0x000006ba
        VCFG    4, 0x0009364c
        VCFG    5, 0x01380570
        li      a0, 8
        li      a1, 0x0
        VALU    0, 19
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC SEARCH
        VMCFG   0, 0x000c6754
        li      a0, 33
        li      a1, 0xc3ee458a
        VMAC    3, 1

# MAC MAG2
        VMCFG   6, 0x00120002
        VMCFG   0, 0x000c5f34
        VMCFG   4, 0x0008449f
        li      a0, 64
        li      a1, 0x3
        VMAC    2, 2

# MAC CMUL
        VMCFG   0, 0x000442f3
        VMCFG   2, 0x00106956
        VMCFG   4, 0x00047a60
        li      a0, 4096
        li      a1, 0x0
        VMAC    1, 0

# MAC CMAC
        VMCFG   6, 0x00150008
        VMCFG   0, 0x000466dc
        VMCFG   2, 0x000c7c8e
        VMCFG   4, 0x00084dc0
        li      a0, 16
        li      a1, 0x0
        VMAC    0, 0

# MAC BFLY
        VMCFG   0, 0x3ffc5625
        VMCFG   2, 0x000c7ace
        VMCFG   4, 0x3ffd6c2d
        VMCFG   5, 0x02f809ac
        li      a0, 2048
        li      a1, 0x1040007
        VMAC    4, 0

# MAC MAG2
        VMCFG   6, 0x0015000c
        VMCFG   0, 0x3ffd555c
        VMCFG   1, 0x00780518
        VMCFG   4, 0x00014eeb
        VMCFG   5, 0x02c00d28
        li      a0, 7
        li      a1, 0x0
        VMAC    2, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY
        VMCFG   0, 0x00194dc3
        VMCFG   1, 0x02000cd0
        VMCFG   2, 0x00085744
        VMCFG   4, 0x000c7ab7
        li      a0, 4
        li      a1, 0x1c90001
        VMAC    4, 0

# MAC CMAC
        VMCFG   6, 0x00130003
        VMCFG   0, 0x00047e95
        VMCFG   2, 0x00106c28
        VMCFG   4, 0x00095168
        VMCFG   5, 0x00ec00e0
        li      a0, 5
        li      a1, 0x1
        VMAC    0, 0

# MAC BFLY
        VMCFG   0, 0x00044b8f
        VMCFG   2, 0x3ffc6fc4
        VMCFG   4, 0x3ff57d27
        VMCFG   5, 0x01e00bc0
        li      a0, 512
        li      a1, 0xec0006
        VMAC    4, 0

# ALU MAX
        VCFG    0, 0x001509ea
        VCFG    1, 0x004409d8
        VCFG    2, 0x000432c5
        VCFG    4, 0x00041dff
        li      a0, 250
        li      a1, 0x1
        VALU    4, 2

# ALU DESCR
        VCFG    7, 0x00c385e4
        VCFG    0, 0x00050423
        VCFG    1, 0x02e401b4
        VCFG    4, 0x3ffc28d1
        li      a0, 64
        li      a1, 0x0
        VALU    1, 0

# MAC BFLY
        VMCFG   0, 0x3ffc6274
        VMCFG   2, 0x00187def
        VMCFG   4, 0x001445d1
        li      a0, 8
        li      a1, 0x1650000
        VMAC    4, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC MAG2
        VMCFG   6, 0x00130010
        VMCFG   0, 0x000467c3
        VMCFG   4, 0x00094070
        VMCFG   5, 0x00700018
        li      a0, 2
        li      a1, 0x3
        VMAC    2, 3

# ALU CORR
        VCFG    6, 0x00080005
        VCFG    7, 0x00212eeb
        VCFG    0, 0x3ffc21b0
        VCFG    2, 0x3ff435d8
        VCFG    4, 0x00100dff
        li      a0, 64
        li      a1, 0x0
        VALU    0, 17

# ALU DESCR
        VCFG    7, 0x00254820
        VCFG    0, 0x00023d30
        VCFG    1, 0x00030000
        VCFG    4, 0x000c1e27
        li      a0, 4
        li      a1, 0x0
        VALU    1, 0

# MAC BFLY
        VMCFG   0, 0x000450c5
        VMCFG   2, 0x3ffc785f
        VMCFG   4, 0x3ffd67ea
        VMCFG   5, 0x03a805d4
        li      a0, 5
        li      a1, 0x1940000
        VMAC    4, 0

# ALU MAX
        VCFG    0, 0x3ffd33c5
        VCFG    1, 0x035c01c0
        VCFG    2, 0x00082c60
        VCFG    4, 0x00020e8c
        VCFG    5, 0x00080000
        li      a0, 64
        li      a1, 0x3
        VALU    4, 2
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC BFLY
        VMCFG   0, 0x00197962
        VMCFG   1, 0x01e407f8
        VMCFG   2, 0x00185d06
        VMCFG   4, 0x3ffc6cf5
        li      a0, 64
        li      a1, 0x960002
        VMAC    4, 1

# ALU ADD
        VCFG    0, 0x00042057
        VCFG    2, 0x3ffc3a52
        VCFG    4, 0x3ff815b7
        li      a0, 16
        li      a1, 0x1
        VALU    2, 2

# ALU CORR
        VCFG    6, 0x00160000
        VCFG    7, 0x007e53c2
        VCFG    0, 0x00022a8d
        VCFG    1, 0x00010000
        li      a0, 5
        li      a1, 0x0
        VALU    0, 16

# MAC BFLY
        VMCFG   0, 0x000c4f8b
        VMCFG   2, 0x000c52bf
        VMCFG   4, 0x3ff57495
        VMCFG   5, 0x018003dc
        li      a0, 100
        li      a1, 0x1550002
        VMAC    4, 1

# MAC MAG2
        VMCFG   6, 0x00140005
        VMCFG   0, 0x00025b93
        VMCFG   1, 0x000c0000
        VMCFG   4, 0x00006657
        li      a0, 33
        li      a1, 0x4
        VMAC    2, 2

# ALU MIN
        VCFG    0, 0x0002164d
        VCFG    1, 0x00080000
        VCFG    2, 0x000c3ca7
        VCFG    4, 0x00040055
        li      a0, 4
        li      a1, 0x1
        VALU    5, 2

# ALU CORR
        VCFG    6, 0x001d0001
        VCFG    7, 0x00ce1083
        VCFG    0, 0x00100203
        VCFG    4, 0x0011334b
        VCFG    5, 0x02340130
        li      a0, 33
        li      a1, 0x0
        VALU    0, 16

# MAC MAG2
        VMCFG   6, 0x00190000
        VMCFG   0, 0x00046ace
        li      a0, 64
        li      a1, 0x1
        VMAC    2, 3

# MAC SEARCH
        VMCFG   0, 0x0002471d
        VMCFG   1, 0x00030000
        li      a0, 8
        li      a1, 0xa5218666
        VMAC    3, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMUL
        VMCFG   0, 0x000849ed
        VMCFG   2, 0x0004508f
        VMCFG   4, 0x00057e4f
        VMCFG   5, 0x00980dc4
        li      a0, 512
        li      a1, 0x0
        VMAC    1, 0

# ALU DESCR
        VCFG    7, 0x007b0a74
        VCFG    0, 0x000c1209
        VCFG    4, 0x000433ad
        li      a0, 4096
        li      a1, 0x0
        VALU    1, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMUL
        VMCFG   0, 0x3ff4575a
        VMCFG   2, 0x000475f9
        VMCFG   4, 0x00084d27
        li      a0, 100
        li      a1, 0x0
        VMAC    1, 1

# ALU CORR
        VCFG    6, 0x00070002
        VCFG    7, 0x000affb0
        VCFG    0, 0x00020d79
        VCFG    1, 0x00030000
        VCFG    2, 0x00081895
        VCFG    4, 0x000422c1
        li      a0, 250
        li      a1, 0x0
        VALU    0, 1

# MAC CMUL
        VMCFG   0, 0x0011584e
        VMCFG   1, 0x02c0067c
        VMCFG   2, 0x00024b05
        VMCFG   3, 0x00010000
        VMCFG   4, 0x000263bf
        VMCFG   5, 0x000a0000
        li      a0, 8
        li      a1, 0x0
        VMAC    1, 0

# ALU ADD
        VCFG    0, 0x00052691
        VCFG    1, 0x01600644
        VCFG    2, 0x0000199d
        VCFG    4, 0x0010003c
        li      a0, 5
        li      a1, 0x1
        VALU    2, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x3ff84773
        VMCFG   2, 0x3ffc79e6
        VMCFG   4, 0x3ffc6ff3
        li      a0, 5
        li      a1, 0x9e0005
        VMAC    4, 1

# ALU THR
        VCFG    0, 0x3ff43a4c
        VCFG    4, 0x3ff42040
        li      a0, 16
        li      a1, 0x1d7df
        VALU    6, 0

# MAC COPY
        VMCFG   0, 0x00097d3e
        VMCFG   1, 0x01800d08
        VMCFG   4, 0x00085dde
        li      a0, 64
        li      a1, 0x4744eeaf
        VMAC    5, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMAC
        VMCFG   6, 0x001a0003
        VMCFG   0, 0x0004570a
        VMCFG   2, 0x0014615c
        VMCFG   4, 0x00047c87
        li      a0, 4
        li      a1, 0x1
        VMAC    0, 1

# MAC MAG2
        VMCFG   6, 0x00130010
        VMCFG   0, 0x000460d1
        VMCFG   4, 0x3ff871a2
        li      a0, 5
        li      a1, 0x4
        VMAC    2, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU CORR
        VCFG    6, 0x00170004
        VCFG    7, 0x00be62ef
        VCFG    0, 0x00002801
        VCFG    4, 0x00020d5f
        VCFG    5, 0x00010000
        li      a0, 4
        li      a1, 0x0
        VALU    0, 16

# MAC SEARCH
        VMCFG   0, 0x0005532c
        VMCFG   1, 0x035c010c
        li      a0, 512
        li      a1, 0xf92a955b
        VMAC    3, 1

# ALU CORR
        VCFG    6, 0x00150005
        VCFG    7, 0x0001de1b
        VCFG    0, 0x000200f9
        VCFG    1, 0x000c0000
        VCFG    2, 0x000d31f1
        VCFG    3, 0x011001e8
        VCFG    4, 0x00041b32
        li      a0, 250
        li      a1, 0x0
        VALU    0, 17

# MAC MAG2
        VMCFG   6, 0x001f0001
        VMCFG   0, 0x00094410
        VMCFG   1, 0x025c03e0
        VMCFG   4, 0x00017c86
        VMCFG   5, 0x01e80ae0
        li      a0, 5
        li      a1, 0x3
        VMAC    2, 3
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU MIN
        VCFG    0, 0x00050a67
        VCFG    1, 0x01a80a24
        VCFG    2, 0x00083360
        VCFG    4, 0x000426b8
        li      a0, 250
        li      a1, 0x2
        VALU    5, 2

# MAC SEARCH
        VMCFG   0, 0x000c615b
        li      a0, 100
        li      a1, 0x4ac17fdb
        VMAC    3, 0

# ALU THR
        VCFG    0, 0x3ff8032c
        VCFG    4, 0x00043773
        li      a0, 8
        li      a1, 0x1b06b
        VALU    6, 0

# MAC COPY
        VMCFG   0, 0x3ffd5752
        VMCFG   1, 0x011806ec
        VMCFG   4, 0x00027dfc
        VMCFG   5, 0x00050000
        li      a0, 4
        li      a1, 0x602b1f4e
        VMAC    5, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU ADD
        VCFG    0, 0x00053b11
        VCFG    1, 0x038c0808
        VCFG    2, 0x00091159
        VCFG    3, 0x03600138
        VCFG    4, 0x00020d4e
        VCFG    5, 0x00020000
        li      a0, 2
        li      a1, 0x0
        VALU    2, 2

# MAC CMAC
        VMCFG   6, 0x000f0001
        VMCFG   0, 0x00147892
        VMCFG   2, 0x000269a9
        VMCFG   3, 0x000a0000
        VMCFG   4, 0x3ff54327
        VMCFG   5, 0x006402d0
        li      a0, 512
        li      a1, 0x1
        VMAC    0, 1

# MAC COPY
        VMCFG   0, 0x00084a9c
        VMCFG   4, 0x000878ed
        li      a0, 33
        li      a1, 0xe4beae2e
        VMAC    5, 1

# MAC COPY
        VMCFG   0, 0x00044a5c
        VMCFG   4, 0x3ff4672f
        li      a0, 7
        li      a1, 0x45e871a4
        VMAC    5, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU ADD
        VCFG    0, 0x000207a6
        VCFG    1, 0x000c0000
        VCFG    2, 0x3ff811c8
        VCFG    4, 0x00142ce6
        li      a0, 8
        li      a1, 0x3
        VALU    2, 2

# MAC MAG2
        VMCFG   6, 0x00110040
        VMCFG   0, 0x00057940
        VMCFG   1, 0x032006ec
        VMCFG   4, 0x0000645a
        li      a0, 16
        li      a1, 0x1
        VMAC    2, 0

# ALU THR
        VCFG    0, 0x3ffd0bb6
        VCFG    1, 0x00b00b48
        VCFG    4, 0x3ff4253b
        li      a0, 512
        li      a1, 0xbac9
        VALU    6, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC MAG2
        VMCFG   6, 0x001b0002
        VMCFG   0, 0x0004413b
        VMCFG   4, 0x00157c83
        VMCFG   5, 0x02900a64
        li      a0, 2
        li      a1, 0x4
        VMAC    2, 1

# ALU MAX
        VCFG    0, 0x0005389f
        VCFG    1, 0x01000840
        VCFG    2, 0x000208bf
        VCFG    3, 0x000a0000
        VCFG    4, 0x3ff81a5d
        li      a0, 250
        li      a1, 0x1
        VALU    4, 2

# MAC BFLY
        VMCFG   0, 0x000550b0
        VMCFG   1, 0x00800034
        VMCFG   2, 0x000c4189
        VMCFG   4, 0x3ff4622f
        li      a0, 8
        li      a1, 0xd90000
        VMAC    4, 0

# MAC BFLY
        VMCFG   0, 0x0008501d
        VMCFG   2, 0x3ffc4337
        VMCFG   4, 0x00147d78
        li      a0, 7
        li      a1, 0x11b0007
        VMAC    4, 1

# MAC CMUL
        VMCFG   0, 0x00096504
        VMCFG   1, 0x03d00178
        VMCFG   2, 0x3ffc596c
        VMCFG   4, 0x3ffc4195
        li      a0, 2
        li      a1, 0x0
        VMAC    1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC SEARCH
        VMCFG   0, 0x3ff46ee4
        li      a0, 33
        li      a1, 0x53595c49
        VMAC    3, 1

# MAC CMUL
        VMCFG   0, 0x00007295
        VMCFG   2, 0x3ff84e75
        VMCFG   4, 0x000c5f75
        li      a0, 64
        li      a1, 0x0
        VMAC    1, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC CMAC
        VMCFG   6, 0x00110000
        VMCFG   0, 0x00046d91
        VMCFG   2, 0x3ff877ed
        li      a0, 5
        li      a1, 0x2
        VMAC    0, 1

# MAC SEARCH
        VMCFG   0, 0x0004765d
        li      a0, 16
        li      a1, 0x2e9c42fd
        VMAC    3, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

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
