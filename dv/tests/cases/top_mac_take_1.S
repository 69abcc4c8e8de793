# ============================================================================
# top_mac_take_1.S  Random MAC and ALU code, made by gen_top_mac_random.py (seed 11)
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

        la      t0, handler
        csrw    mtvec, t0
        li      t0, 0x20000
        csrs    mie, t0
        csrsi   mstatus, 8

# ALU CORR
        VCFG    6, 0x000c0020
        VCFG    7, 0x0030d0b1
        VCFG    0, 0x00041d6a
        VCFG    4, 0x00042ca2
        li      a0, 33
        li      a1, 0x0
        VALU    0, 16

# MAC SEARCH
        VMCFG   0, 0x3ff95a6d
        VMCFG   1, 0x040009a0
        li      a0, 100
        li      a1, 0x50684bf
        VMAC    3, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMAC
        VMCFG   6, 0x000e0000
        VMCFG   0, 0x3ffc4e80
        VMCFG   2, 0x00026457
        VMCFG   3, 0x00080000
        li      a0, 16
        li      a1, 0x1
        VMAC    0, 3
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC MAG2
        VMCFG   6, 0x00180040
        VMCFG   0, 0x0002582a
        VMCFG   1, 0x00090000
        VMCFG   4, 0x3ff947b3
        VMCFG   5, 0x010c06b8
        li      a0, 4
        li      a1, 0x3
        VMAC    2, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU ADD
        VCFG    0, 0x0011110b
        VCFG    1, 0x010c00f4
        VCFG    2, 0x3ffd3231
        VCFG    3, 0x01100178
        VCFG    4, 0x0002047d
        VCFG    5, 0x00060000
        li      a0, 5
        li      a1, 0x0
        VALU    2, 2

# ALU ADD
        VCFG    0, 0x000c0a34
        VCFG    2, 0x00021e7f
        VCFG    3, 0x00020000
        VCFG    4, 0x00042425
        li      a0, 2
        li      a1, 0x0
        VALU    2, 2

# MAC BFLY
        VMCFG   0, 0x3ffc6c22
        VMCFG   2, 0x3ffd515f
        VMCFG   3, 0x00940148
        VMCFG   4, 0x00044d51
        li      a0, 3
        li      a1, 0x1ff0000
        VMAC    4, 0

# ALU CORR
        VCFG    6, 0x00130040
        VCFG    7, 0x007b1ffc
        VCFG    0, 0x00023f8f
        VCFG    1, 0x00080000
        VCFG    4, 0x00052562
        VCFG    5, 0x02f404d0
        li      a0, 3
        li      a1, 0x0
        VALU    0, 3

# MAC COPY
        VMCFG   0, 0x000154e5
        VMCFG   1, 0x0204032c
        VMCFG   4, 0x000846da
        li      a0, 8
        li      a1, 0x3dd1e044
        VMAC    5, 0

# MAC CMAC
        VMCFG   6, 0x00140000
        VMCFG   0, 0x3ff86c3d
        VMCFG   2, 0x00104a17
        li      a0, 8
        li      a1, 0x1
        VMAC    0, 3

# MAC CMAC
        VMCFG   6, 0x00140040
        VMCFG   0, 0x00007459
        VMCFG   2, 0x000850ca
        VMCFG   4, 0x000c4798
        li      a0, 7
        li      a1, 0x4
        VMAC    0, 2

# MAC BFLY
        VMCFG   0, 0x000d420f
        VMCFG   1, 0x02e4002c
        VMCFG   2, 0x3ffc55bb
        VMCFG   4, 0x000d7a05
        VMCFG   5, 0x016c08a0
        li      a0, 250
        li      a1, 0xca0001
        VMAC    4, 1

# MAC BFLY
        VMCFG   0, 0x00185037
        VMCFG   2, 0x000c7afa
        VMCFG   4, 0x0014468e
        li      a0, 512
        li      a1, 0x1cd0002
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC SEARCH
        VMCFG   0, 0x000c4080
        li      a0, 3
        li      a1, 0xca71067b
        VMAC    3, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU SUB
        VCFG    0, 0x00043ab8
        VCFG    2, 0x00041f0e
        VCFG    4, 0x00022e15
        VCFG    5, 0x000c0000
        li      a0, 5
        li      a1, 0x3
        VALU    3, 2

# MAC SEARCH
        VMCFG   0, 0x00147835
        li      a0, 33
        li      a1, 0x8fc0819e
        VMAC    3, 0

# ALU THR
        VCFG    0, 0x0015180d
        VCFG    1, 0x0088080c
        VCFG    4, 0x00040168
        li      a0, 64
        li      a1, 0x1fd97
        VALU    6, 0

# MAC CMUL
        VMCFG   0, 0x3ff87cee
        VMCFG   2, 0x00116363
        VMCFG   3, 0x02080208
        VMCFG   4, 0x00104a26
        li      a0, 512
        li      a1, 0x0
        VMAC    1, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC SEARCH
        VMCFG   0, 0x00114859
        VMCFG   1, 0x007807fc
        li      a0, 2
        li      a1, 0x5af806ef
        VMAC    3, 0

# MAC CMAC
        VMCFG   6, 0x00190005
        VMCFG   0, 0x001466fc
        VMCFG   2, 0x0014745d
        VMCFG   4, 0x00014427
        VMCFG   5, 0x02c802e4
        li      a0, 16
        li      a1, 0x4
        VMAC    0, 0

# MAC MAG2
        VMCFG   6, 0x000e0001
        VMCFG   0, 0x00145408
        VMCFG   4, 0x00016194
        VMCFG   5, 0x00280188
        li      a0, 4
        li      a1, 0x2
        VMAC    2, 3

# MAC MAG2
        VMCFG   6, 0x001b0000
        VMCFG   0, 0x3ff46f66
        li      a0, 250
        li      a1, 0x0
        VMAC    2, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC COPY
        VMCFG   0, 0x001148f1
        VMCFG   1, 0x01c4083c
        VMCFG   4, 0x3ff47bf0
        li      a0, 250
        li      a1, 0x18c23ef0
        VMAC    5, 1
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC BFLY
        VMCFG   0, 0x000452b6
        VMCFG   2, 0x00187cf1
        VMCFG   4, 0x3ff46ae9
        li      a0, 8
        li      a1, 0xa90003
        VMAC    4, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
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
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x001956a8
        VMCFG   1, 0x03480574
        VMCFG   2, 0x000d783e
        VMCFG   3, 0x039805b0
        VMCFG   4, 0x3ff54b41
        VMCFG   5, 0x01200aa8
        li      a0, 64
        li      a1, 0xb90006
        VMAC    4, 1

# MAC MAG2
        VMCFG   6, 0x00180000
        VMCFG   0, 0x000c5e32
        li      a0, 33
        li      a1, 0x4
        VMAC    2, 2
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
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
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x3ffc7330
        VMCFG   2, 0x00184270
        VMCFG   4, 0x3ff46171
        li      a0, 7
        li      a1, 0x1a90008
        VMAC    4, 0

# MAC CMAC
        VMCFG   6, 0x001b0005
        VMCFG   0, 0x00157842
        VMCFG   1, 0x013807b8
        VMCFG   2, 0x000c5979
        VMCFG   4, 0x0002415e
        VMCFG   5, 0x000a0000
        li      a0, 64
        li      a1, 0x3
        VMAC    0, 3

# MAC BFLY
        VMCFG   0, 0x000d7412
        VMCFG   1, 0x031003e4
        VMCFG   2, 0x3ffd4590
        VMCFG   3, 0x03c0024c
        VMCFG   4, 0x000c53ae
        li      a0, 2
        li      a1, 0xe50001
        VMAC    4, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU CORR
        VCFG    6, 0x001a0008
        VCFG    7, 0x00be6e0e
        VCFG    0, 0x00041948
        VCFG    2, 0x00080f65
        VCFG    4, 0x00023b7e
        VCFG    5, 0x00090000
        li      a0, 250
        li      a1, 0x0
        VALU    0, 17

# MAC MAG2
        VMCFG   6, 0x0012000c
        VMCFG   0, 0x000551bc
        VMCFG   1, 0x005001a0
        VMCFG   4, 0x000472c4
        li      a0, 5
        li      a1, 0x0
        VMAC    2, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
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
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU DESCR
        VCFG    7, 0x007e9160
        VCFG    0, 0x000423d5
        VCFG    4, 0x3ff436d2
        li      a0, 8
        li      a1, 0x0
        VALU    1, 0

# ALU DESCR
        VCFG    7, 0x004a777b
        VCFG    0, 0x00042daf
        VCFG    4, 0x3ff4031a
        li      a0, 250
        li      a1, 0x0
        VALU    1, 0

# MAC COPY
        VMCFG   0, 0x0005652a
        VMCFG   1, 0x009c04f4
        VMCFG   4, 0x3ff4729d
        li      a0, 100
        li      a1, 0x76a8be8a
        VMAC    5, 0

# MAC BFLY
        VMCFG   0, 0x000c68ef
        VMCFG   2, 0x000c59c0
        VMCFG   4, 0x00144cc9
        li      a0, 250
        li      a1, 0x780005
        VMAC    4, 1

# ALU DESCR
        VCFG    7, 0x00ad502d
        VCFG    0, 0x3ff8163d
        VCFG    4, 0x3ffc3c7c
        li      a0, 2
        li      a1, 0x0
        VALU    1, 0

# ALU ADD
        VCFG    0, 0x00141513
        VCFG    2, 0x00040d87
        VCFG    4, 0x000222b0
        VCFG    5, 0x00050000
        li      a0, 7
        li      a1, 0x1
        VALU    2, 2

# MAC CMAC
        VMCFG   6, 0x00100040
        VMCFG   0, 0x00096e0c
        VMCFG   1, 0x01fc0c3c
        VMCFG   2, 0x00107c9e
        VMCFG   4, 0x3ffc445f
        li      a0, 3
        li      a1, 0x0
        VMAC    0, 0

# MAC BFLY
        VMCFG   0, 0x000c40c7
        VMCFG   2, 0x3ffc6053
        VMCFG   4, 0x00047d74
        li      a0, 250
        li      a1, 0x1830000
        VMAC    4, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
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
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x000473ac
        VMCFG   2, 0x3ff865bd
        VMCFG   4, 0x0004408c
        li      a0, 16
        li      a1, 0x12b0008
        VMAC    4, 1

# MAC MAG2
        VMCFG   6, 0x00130010
        VMCFG   0, 0x00054720
        VMCFG   1, 0x02400670
        VMCFG   4, 0x000c7f57
        li      a0, 8
        li      a1, 0x4
        VMAC    2, 0

# MAC BFLY
        VMCFG   0, 0x000c78c9
        VMCFG   2, 0x0004579a
        VMCFG   4, 0x00044be3
        li      a0, 5
        li      a1, 0xde0000
        VMAC    4, 0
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
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC SEARCH
        VMCFG   0, 0x00005887
        li      a0, 4
        li      a1, 0xcf5cb233
        VMAC    3, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU CORR
        VCFG    6, 0x001d000c
        VCFG    7, 0x00bfa3f7
        VCFG    0, 0x001419b7
        VCFG    4, 0x0002262d
        VCFG    5, 0x00070000
        li      a0, 7
        li      a1, 0x0
        VALU    0, 16

# ALU CORR
        VCFG    6, 0x00130002
        VCFG    7, 0x0067cc51
        VCFG    0, 0x00020225
        VCFG    1, 0x00080000
        VCFG    2, 0x0000147f
        VCFG    4, 0x00023ec6
        VCFG    5, 0x000b0000
        li      a0, 16
        li      a1, 0x0
        VALU    0, 17

# MAC COPY
        VMCFG   0, 0x0002469d
        VMCFG   1, 0x000c0000
        VMCFG   4, 0x0004594a
        li      a0, 16
        li      a1, 0x9069e679
        VMAC    5, 1

# MAC SEARCH
        VMCFG   0, 0x3ffc69e9
        li      a0, 3
        li      a1, 0x6065911a
        VMAC    3, 1

# MAC CMAC
        VMCFG   6, 0x00110001
        VMCFG   0, 0x00046336
        VMCFG   2, 0x000557c0
        VMCFG   3, 0x010006f0
        VMCFG   4, 0x3ffc7daa
        li      a0, 4
        li      a1, 0x1
        VMAC    0, 3
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU ADD
        VCFG    0, 0x3ffc37d7
        VCFG    2, 0x3ff41097
        VCFG    4, 0x00092635
        VCFG    5, 0x016404e8
        li      a0, 100
        li      a1, 0x3
        VALU    2, 2

# MAC CMUL
        VMCFG   0, 0x000c777c
        VMCFG   2, 0x00144489
        VMCFG   4, 0x0008564f
        li      a0, 3
        li      a1, 0x0
        VMAC    1, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x3ff953cb
        VMCFG   1, 0x039001fc
        VMCFG   2, 0x00194b44
        VMCFG   3, 0x03b40918
        VMCFG   4, 0x3ff47875
        li      a0, 512
        li      a1, 0x5d0005
        VMAC    4, 0
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC SEARCH
        VMCFG   0, 0x3ff56d9c
        VMCFG   1, 0x017c0d48
        li      a0, 2
        li      a1, 0x5d171bd3
        VMAC    3, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU CORR
        VCFG    6, 0x00010080
        VCFG    7, 0x00697936
        VCFG    0, 0x00041c5d
        VCFG    4, 0x00020ac2
        VCFG    5, 0x00030000
        li      a0, 250
        li      a1, 0x0
        VALU    0, 19

# MAC CMUL
        VMCFG   0, 0x00046f09
        VMCFG   2, 0x3ff54d46
        VMCFG   3, 0x03b00b04
        VMCFG   4, 0x000c5f8b
        li      a0, 2
        li      a1, 0x0
        VMAC    1, 0

# MAC BFLY
        VMCFG   0, 0x000471bf
        VMCFG   2, 0x3ff85ddc
        VMCFG   4, 0x001449c0
        li      a0, 64
        li      a1, 0x1ba0008
        VMAC    4, 1

# MAC CMAC
        VMCFG   6, 0x000f0008
        VMCFG   0, 0x00085230
        VMCFG   2, 0x00004bcc
        VMCFG   4, 0x3ff87540
        li      a0, 16
        li      a1, 0x4
        VMAC    0, 0

# ALU SUB
        VCFG    0, 0x00020993
        VCFG    1, 0x000c0000
        VCFG    2, 0x00023e1a
        VCFG    3, 0x00020000
        VCFG    4, 0x00142cb6
        li      a0, 4
        li      a1, 0x3
        VALU    3, 2
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC SEARCH
        VMCFG   0, 0x0010569b
        li      a0, 8
        li      a1, 0x24aa823e
        VMAC    3, 0

# MAC COPY
        VMCFG   0, 0x00144676
        VMCFG   4, 0x00085620
        li      a0, 8
        li      a1, 0xa2a82435
        VMAC    5, 1

# ALU CORR
        VCFG    6, 0x00150040
        VCFG    7, 0x00f01412
        VCFG    0, 0x3ff80287
        VCFG    4, 0x000d2b8e
        VCFG    5, 0x00840b5c
        li      a0, 7
        li      a1, 0x0
        VALU    0, 3

# ALU CORR
        VCFG    6, 0x000e0020
        VCFG    7, 0x00e53e55
        VCFG    0, 0x0000173a
        VCFG    4, 0x00013777
        VCFG    5, 0x00bc0764
        li      a0, 8
        li      a1, 0x0
        VALU    0, 0

# MAC SEARCH
        VMCFG   0, 0x00044543
        li      a0, 100
        li      a1, 0x6c6710ed
        VMAC    3, 0

# MAC CMUL
        VMCFG   0, 0x00055e56
        VMCFG   1, 0x03b40c00
        VMCFG   2, 0x001041ed
        VMCFG   4, 0x00157bc0
        VMCFG   5, 0x032c0a50
        li      a0, 2
        li      a1, 0x0
        VMAC    1, 0

# ALU CORR
        VCFG    6, 0x000b0080
        VCFG    7, 0x00c56f91
        VCFG    0, 0x3ff50516
        VCFG    1, 0x01c803c0
        VCFG    4, 0x000c178c
        li      a0, 250
        li      a1, 0x0
        VALU    0, 19

# MAC CMAC
        VMCFG   6, 0x001a0010
        VMCFG   0, 0x3ff85e22
        VMCFG   2, 0x00046252
        VMCFG   4, 0x0002779d
        VMCFG   5, 0x000a0000
        li      a0, 5
        li      a1, 0x1
        VMAC    0, 2
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC CMAC
        VMCFG   6, 0x001c0040
        VMCFG   0, 0x00006e8b
        VMCFG   2, 0x00027ba9
        VMCFG   3, 0x00080000
        VMCFG   4, 0x0004541b
        li      a0, 33
        li      a1, 0x1
        VMAC    0, 3

# MAC CMAC
        VMCFG   6, 0x00190002
        VMCFG   0, 0x3ff9515b
        VMCFG   1, 0x03c40138
        VMCFG   2, 0x3ff4475b
        VMCFG   4, 0x0005779c
        VMCFG   5, 0x01f006b0
        li      a0, 2
        li      a1, 0x4
        VMAC    0, 3
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC CMAC
        VMCFG   6, 0x001e0004
        VMCFG   0, 0x00085c32
        VMCFG   2, 0x000446e4
        VMCFG   4, 0x000865e0
        li      a0, 250
        li      a1, 0x4
        VMAC    0, 1

# MAC SEARCH
        VMCFG   0, 0x000075cf
        li      a0, 33
        li      a1, 0x7d7ebfac
        VMAC    3, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU ADD
        VCFG    0, 0x00140c93
        VCFG    2, 0x000036f6
        VCFG    4, 0x3ffd12d1
        VCFG    5, 0x00780274
        li      a0, 7
        li      a1, 0x1
        VALU    2, 2

# MAC CMAC
        VMCFG   6, 0x00180004
        VMCFG   0, 0x00156215
        VMCFG   1, 0x02c000e0
        VMCFG   2, 0x00084fa1
        VMCFG   4, 0x00027415
        VMCFG   5, 0x00090000
        li      a0, 3
        li      a1, 0x3
        VMAC    0, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x3ffc5cf8
        VMCFG   2, 0x00086b61
        VMCFG   4, 0x000d76bc
        VMCFG   5, 0x01840584
        li      a0, 33
        li      a1, 0xd10002
        VMAC    4, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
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
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU THR
        VCFG    0, 0x00083b4e
        VCFG    4, 0x3ffc0781
        li      a0, 512
        li      a1, 0x4483
        VALU    6, 0

# MAC CMAC
        VMCFG   6, 0x00180008
        VMCFG   0, 0x3ff9685c
        VMCFG   1, 0x00d40798
        VMCFG   2, 0x0001487f
        VMCFG   3, 0x01ec0850
        VMCFG   4, 0x3ff854d3
        li      a0, 33
        li      a1, 0x2
        VMAC    0, 2
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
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
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x3ffd4456
        VMCFG   1, 0x029c040c
        VMCFG   2, 0x0005583b
        VMCFG   3, 0x029805f8
        VMCFG   4, 0x3ffd7b34
        VMCFG   5, 0x01800a44
        li      a0, 3
        li      a1, 0x370004
        VMAC    4, 1

# MAC CMAC
        VMCFG   6, 0x001d0010
        VMCFG   0, 0x00026c38
        VMCFG   1, 0x00080000
        VMCFG   2, 0x3ff84138
        VMCFG   4, 0x000078bb
        li      a0, 250
        li      a1, 0x3
        VMAC    0, 1

# ALU MIN
        VCFG    0, 0x00140c9a
        VCFG    2, 0x00023287
        VCFG    3, 0x00080000
        VCFG    4, 0x00142aac
        li      a0, 7
        li      a1, 0x1
        VALU    5, 2

# MAC BFLY
        VMCFG   0, 0x00084fb3
        VMCFG   2, 0x3ffd7607
        VMCFG   3, 0x03540490
        VMCFG   4, 0x3ff457fa
        li      a0, 5
        li      a1, 0xc40002
        VMAC    4, 0

# ALU THR
        VCFG    0, 0x00141f61
        VCFG    4, 0x00022f6c
        VCFG    5, 0x00070000
        li      a0, 512
        li      a1, 0x737a
        VALU    6, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU DESCR
        VCFG    7, 0x002eff15
        VCFG    0, 0x00093c54
        VCFG    1, 0x03640904
        VCFG    4, 0x00022404
        VCFG    5, 0x000b0000
        li      a0, 250
        li      a1, 0x0
        VALU    1, 0

# ALU THR
        VCFG    0, 0x00042f19
        VCFG    4, 0x00043893
        li      a0, 100
        li      a1, 0xec96
        VALU    6, 0

# ALU MAX
        VCFG    0, 0x0005333c
        VCFG    1, 0x00580318
        VCFG    2, 0x001413d8
        VCFG    4, 0x00042f75
        li      a0, 250
        li      a1, 0x0
        VALU    4, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x000874b3
        VMCFG   2, 0x000d695b
        VMCFG   3, 0x007808e4
        VMCFG   4, 0x3ffc5dd8
        li      a0, 512
        li      a1, 0x18e0002
        VMAC    4, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC MAG2
        VMCFG   6, 0x001d0004
        VMCFG   0, 0x00027282
        VMCFG   1, 0x000b0000
        VMCFG   4, 0x00026478
        VMCFG   5, 0x00080000
        li      a0, 33
        li      a1, 0x2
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
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU CORR
        VCFG    6, 0x00100004
        VCFG    7, 0x00f05a7d
        VCFG    0, 0x00090774
        VCFG    1, 0x04000714
        VCFG    4, 0x000528d8
        VCFG    5, 0x015c089c
        li      a0, 16
        li      a1, 0x0
        VALU    0, 16

# ALU SUB
        VCFG    0, 0x00022baa
        VCFG    1, 0x00020000
        VCFG    2, 0x000217d7
        VCFG    3, 0x00050000
        VCFG    4, 0x00100cc6
        li      a0, 7
        li      a1, 0x3
        VALU    3, 2

# ALU THR
        VCFG    0, 0x00020a5b
        VCFG    1, 0x00040000
        VCFG    4, 0x3ffc28db
        li      a0, 16
        li      a1, 0x180f
        VALU    6, 0

# MAC CMAC
        VMCFG   6, 0x00160040
        VMCFG   0, 0x00086180
        VMCFG   2, 0x001479be
        VMCFG   4, 0x00045b1e
        li      a0, 7
        li      a1, 0x4
        VMAC    0, 3
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU CORR
        VCFG    6, 0x000d0010
        VCFG    7, 0x002cb023
        VCFG    0, 0x3ff53969
        VCFG    1, 0x00780940
        VCFG    4, 0x00082ffa
        li      a0, 2
        li      a1, 0x0
        VALU    0, 16

# MAC CMUL
        VMCFG   0, 0x000454bd
        VMCFG   2, 0x00007c19
        VMCFG   4, 0x000446cb
        li      a0, 8
        li      a1, 0x0
        VMAC    1, 0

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
