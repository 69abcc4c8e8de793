# ============================================================================
# top_mac_take_2.S  Random MAC and ALU code, made by gen_top_mac_random.py (seed 12)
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

# MAC CMAC
        VMCFG   6, 0x0013000c
        VMCFG   0, 0x00105b03
        VMCFG   2, 0x00046eb2
        VMCFG   4, 0x3ffc7905
        li      a0, 5
        li      a1, 0x1
        VMAC    0, 3

# MAC BFLY
        VMCFG   0, 0x00087036
        VMCFG   2, 0x3ff84aef
        VMCFG   4, 0x000d6805
        VMCFG   5, 0x00140804
        li      a0, 64
        li      a1, 0xc10002
        VMAC    4, 0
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
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU THR
        VCFG    0, 0x00151995
        VCFG    1, 0x021407a0
        VCFG    4, 0x000c3e3c
        li      a0, 250
        li      a1, 0x78f1
        VALU    6, 0

# ALU THR
        VCFG    0, 0x00141e3e
        VCFG    4, 0x0008291e
        li      a0, 2
        li      a1, 0x151eb
        VALU    6, 0

# MAC SEARCH
        VMCFG   0, 0x0011432d
        VMCFG   1, 0x03f800f0
        li      a0, 4
        li      a1, 0x3dc1523c
        VMAC    3, 0

# MAC BFLY
        VMCFG   0, 0x00186526
        VMCFG   2, 0x000444f9
        VMCFG   4, 0x00045255
        li      a0, 3
        li      a1, 0x1630003
        VMAC    4, 0

# MAC COPY
        VMCFG   0, 0x3ff57c6f
        VMCFG   1, 0x02d80adc
        VMCFG   4, 0x00045d05
        li      a0, 7
        li      a1, 0x1fedadeb
        VMAC    5, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x000c4f88
        VMCFG   2, 0x00096747
        VMCFG   3, 0x02680574
        VMCFG   4, 0x000c5319
        li      a0, 4
        li      a1, 0xb40005
        VMAC    4, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC CMUL
        VMCFG   0, 0x00046ede
        VMCFG   2, 0x001447fe
        VMCFG   4, 0x00045747
        li      a0, 64
        li      a1, 0x0
        VMAC    1, 0

# MAC SEARCH
        VMCFG   0, 0x000279d4
        VMCFG   1, 0x00060000
        li      a0, 3
        li      a1, 0xbb75156a
        VMAC    3, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC SEARCH
        VMCFG   0, 0x3ff85a45
        li      a0, 8
        li      a1, 0xa0a2aa85
        VMAC    3, 0
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU CORR
        VCFG    6, 0x000b0005
        VCFG    7, 0x003480c0
        VCFG    0, 0x00043892
        VCFG    2, 0x00042b7b
        VCFG    4, 0x000c1464
        li      a0, 16
        li      a1, 0x0
        VALU    0, 17

# MAC CMAC
        VMCFG   6, 0x00120001
        VMCFG   0, 0x000469fb
        VMCFG   2, 0x00044346
        VMCFG   4, 0x00107668
        li      a0, 2
        li      a1, 0x1
        VMAC    0, 2

# MAC BFLY
        VMCFG   0, 0x000458e9
        VMCFG   2, 0x00047fba
        VMCFG   4, 0x3ffc6da8
        li      a0, 33
        li      a1, 0x1a80006
        VMAC    4, 0

# MAC CMAC
        VMCFG   6, 0x000e0005
        VMCFG   0, 0x000260e5
        VMCFG   1, 0x000b0000
        VMCFG   2, 0x3ff44f36
        VMCFG   4, 0x00107ac6
        li      a0, 5
        li      a1, 0x0
        VMAC    0, 0

# MAC BFLY
        VMCFG   0, 0x0004645f
        VMCFG   2, 0x001943c7
        VMCFG   3, 0x00e003a8
        VMCFG   4, 0x00145ae2
        li      a0, 100
        li      a1, 0x1720000
        VMAC    4, 1

# ALU DESCR
        VCFG    7, 0x0031dc41
        VCFG    0, 0x00002b92
        VCFG    4, 0x00021887
        VCFG    5, 0x00070000
        li      a0, 33
        li      a1, 0x0
        VALU    1, 0

# ALU DESCR
        VCFG    7, 0x006b215c
        VCFG    0, 0x00041fc2
        VCFG    4, 0x00153a26
        VCFG    5, 0x00b00988
        li      a0, 7
        li      a1, 0x0
        VALU    1, 0

# ALU CORR
        VCFG    6, 0x00040048
        VCFG    7, 0x006656b0
        VCFG    0, 0x3ffc3bbf
        VCFG    4, 0x0004297f
        li      a0, 8
        li      a1, 0x0
        VALU    0, 19

# MAC CMAC
        VMCFG   6, 0x00110003
        VMCFG   0, 0x00117495
        VMCFG   1, 0x00f80484
        VMCFG   2, 0x00084601
        VMCFG   4, 0x00015a66
        VMCFG   5, 0x00fc0a30
        li      a0, 3
        li      a1, 0x3
        VMAC    0, 0

# MAC COPY
        VMCFG   0, 0x000969f6
        VMCFG   1, 0x00fc0970
        VMCFG   4, 0x00104ade
        li      a0, 16
        li      a1, 0x5c0201a3
        VMAC    5, 0

# MAC COPY
        VMCFG   0, 0x3ff44a0e
        VMCFG   4, 0x3ff95d62
        VMCFG   5, 0x01ac0d48
        li      a0, 7
        li      a1, 0xd6308385
        VMAC    5, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC BFLY
        VMCFG   0, 0x000454ac
        VMCFG   2, 0x00084834
        VMCFG   4, 0x3ff46609
        li      a0, 64
        li      a1, 0x1f60008
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC COPY
        VMCFG   0, 0x3ff441d9
        VMCFG   4, 0x00045fcf
        li      a0, 64
        li      a1, 0x9e0bbc20
        VMAC    5, 1

# MAC BFLY
        VMCFG   0, 0x3ff84485
        VMCFG   2, 0x00047253
        VMCFG   4, 0x3ff458dc
        li      a0, 64
        li      a1, 0x80008
        VMAC    4, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC CMAC
        VMCFG   6, 0x00170003
        VMCFG   0, 0x00047480
        VMCFG   2, 0x0002655d
        VMCFG   3, 0x00030000
        VMCFG   4, 0x3ffd4e1e
        VMCFG   5, 0x01cc0d50
        li      a0, 250
        li      a1, 0x2
        VMAC    0, 2
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU ADD
        VCFG    0, 0x3ff83698
        VCFG    2, 0x000526e3
        VCFG    3, 0x02d805b8
        VCFG    4, 0x00021d46
        VCFG    5, 0x00060000
        li      a0, 7
        li      a1, 0x2
        VALU    2, 2

# ALU CORR
        VCFG    6, 0x00140008
        VCFG    7, 0x00d6be24
        VCFG    0, 0x0002068a
        VCFG    1, 0x00040000
        VCFG    4, 0x0004121c
        li      a0, 64
        li      a1, 0x0
        VALU    0, 16

# MAC CMAC
        VMCFG   6, 0x00130005
        VMCFG   0, 0x3ffc7f5c
        VMCFG   2, 0x00086228
        VMCFG   4, 0x00005f54
        li      a0, 4096
        li      a1, 0x2
        VMAC    0, 3

# MAC BFLY
        VMCFG   0, 0x001954ce
        VMCFG   1, 0x02d002b0
        VMCFG   2, 0x000c64f0
        VMCFG   4, 0x0005441c
        VMCFG   5, 0x034c0368
        li      a0, 33
        li      a1, 0xc30005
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
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC MAG2
        VMCFG   6, 0x001e0001
        VMCFG   0, 0x00047a60
        VMCFG   4, 0x00004572
        li      a0, 16
        li      a1, 0x1
        VMAC    2, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC MAG2
        VMCFG   6, 0x001b0001
        VMCFG   0, 0x00145857
        VMCFG   4, 0x3ff96909
        VMCFG   5, 0x00ac08c4
        li      a0, 33
        li      a1, 0x1
        VMAC    2, 0

# MAC CMUL
        VMCFG   0, 0x001445da
        VMCFG   2, 0x00005097
        VMCFG   4, 0x00027ce6
        VMCFG   5, 0x00030000
        li      a0, 64
        li      a1, 0x0
        VMAC    1, 0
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

# ALU MAX
        VCFG    0, 0x000204d4
        VCFG    1, 0x00010000
        VCFG    2, 0x00022bdf
        VCFG    3, 0x00050000
        VCFG    4, 0x3ffd3f50
        VCFG    5, 0x00f40ea8
        li      a0, 3
        li      a1, 0x3
        VALU    4, 2

# ALU CORR
        VCFG    6, 0x00170008
        VCFG    7, 0x001b19ce
        VCFG    0, 0x0009363a
        VCFG    1, 0x02d00534
        VCFG    2, 0x00102f43
        VCFG    4, 0x00050665
        VCFG    5, 0x00b00664
        li      a0, 16
        li      a1, 0x0
        VALU    0, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# ALU CORR
        VCFG    6, 0x00050040
        VCFG    7, 0x00f7782e
        VCFG    0, 0x00113b72
        VCFG    1, 0x00bc0b00
        VCFG    4, 0x000d1c95
        VCFG    5, 0x03e40ba4
        li      a0, 250
        li      a1, 0x0
        VALU    0, 3
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# MAC CMUL
        VMCFG   0, 0x3ff86430
        VMCFG   2, 0x00025030
        VMCFG   3, 0x00070000
        VMCFG   4, 0x000d71d2
        VMCFG   5, 0x01740134
        li      a0, 512
        li      a1, 0x0
        VMAC    1, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC MAG2
        VMCFG   6, 0x000c0010
        VMCFG   0, 0x00005497
        VMCFG   4, 0x000242d0
        VMCFG   5, 0x00090000
        li      a0, 4
        li      a1, 0x1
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
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x00084acb
        VMCFG   2, 0x000d73a0
        VMCFG   3, 0x03000268
        VMCFG   4, 0x001461fb
        li      a0, 64
        li      a1, 0xbd0007
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU CORR
        VCFG    6, 0x00040005
        VCFG    7, 0x001fda4a
        VCFG    0, 0x000211eb
        VCFG    1, 0x00020000
        VCFG    2, 0x00003d82
        VCFG    4, 0x3ff409e9
        li      a0, 4
        li      a1, 0x0
        VALU    0, 17

# MAC COPY
        VMCFG   0, 0x000575f3
        VMCFG   1, 0x03bc0544
        VMCFG   4, 0x00086f68
        li      a0, 64
        li      a1, 0xa0d147c3
        VMAC    5, 0

# ALU ADD
        VCFG    0, 0x00000dae
        VCFG    2, 0x3ff43d29
        VCFG    4, 0x000425b4
        li      a0, 100
        li      a1, 0x1
        VALU    2, 2

# MAC COPY
        VMCFG   0, 0x0014634f
        VMCFG   4, 0x00085835
        li      a0, 4
        li      a1, 0x5731c26
        VMAC    5, 0

# ALU CORR
        VCFG    6, 0x00000040
        VCFG    7, 0x00a96949
        VCFG    0, 0x00042100
        VCFG    4, 0x000231fd
        VCFG    5, 0x00090000
        li      a0, 33
        li      a1, 0x0
        VALU    0, 19
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU CORR
        VCFG    6, 0x000b0000
        VCFG    7, 0x00331300
        VCFG    0, 0x0004389f
        VCFG    2, 0x000018f4
        li      a0, 2
        li      a1, 0x0
        VALU    0, 17

# MAC CMAC
        VMCFG   6, 0x00120001
        VMCFG   0, 0x00085516
        VMCFG   2, 0x001461e5
        VMCFG   4, 0x00027ddb
        VMCFG   5, 0x00030000
        li      a0, 5
        li      a1, 0x3
        VMAC    0, 0

# MAC COPY
        VMCFG   0, 0x00026882
        VMCFG   1, 0x00030000
        VMCFG   4, 0x001053ce
        li      a0, 64
        li      a1, 0x6ef1bfbd
        VMAC    5, 0

# MAC BFLY
        VMCFG   0, 0x000c68c0
        VMCFG   2, 0x3ff9404f
        VMCFG   3, 0x00340028
        VMCFG   4, 0x00147f40
        li      a0, 64
        li      a1, 0x800009
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# ALU CORR
        VCFG    6, 0x001f0002
        VCFG    7, 0x00903170
        VCFG    0, 0x00040355
        VCFG    4, 0x3ffc1a0f
        li      a0, 100
        li      a1, 0x0
        VALU    0, 16

# MAC BFLY
        VMCFG   0, 0x00087ca8
        VMCFG   2, 0x3ff84484
        VMCFG   4, 0x0004574f
        li      a0, 512
        li      a1, 0xe20001
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC CMUL
        VMCFG   0, 0x3ff96f0b
        VMCFG   1, 0x00d40e54
        VMCFG   2, 0x000045f6
        VMCFG   4, 0x3ff477e2
        li      a0, 33
        li      a1, 0x0
        VMAC    1, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU MIN
        VCFG    0, 0x3ff5302d
        VCFG    1, 0x01580028
        VCFG    2, 0x3ff403c4
        VCFG    4, 0x00041bf0
        li      a0, 64
        li      a1, 0x1
        VALU    5, 2

# MAC BFLY
        VMCFG   0, 0x3ff849dd
        VMCFG   2, 0x00185b22
        VMCFG   4, 0x3ff4706a
        li      a0, 16
        li      a1, 0x1f30006
        VMAC    4, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x3ffc42e3
        VMCFG   2, 0x3ffc5703
        VMCFG   4, 0x000c78db
        li      a0, 64
        li      a1, 0x930002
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
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC MAG2
        VMCFG   6, 0x001b0005
        VMCFG   0, 0x00147367
        VMCFG   4, 0x00005a5f
        li      a0, 3
        li      a1, 0x2
        VMAC    2, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC COPY
        VMCFG   0, 0x3ff87736
        VMCFG   4, 0x00084ee3
        li      a0, 4
        li      a1, 0x6c7b9ca4
        VMAC    5, 0

# MAC CMAC
        VMCFG   6, 0x00180005
        VMCFG   0, 0x00047045
        VMCFG   2, 0x0005697f
        VMCFG   3, 0x01d4082c
        VMCFG   4, 0x00045f78
        li      a0, 100
        li      a1, 0x2
        VMAC    0, 0

# ALU CORR
        VCFG    6, 0x00000004
        VCFG    7, 0x00821400
        VCFG    0, 0x000420f6
        VCFG    2, 0x00003d4f
        VCFG    4, 0x00040eb2
        li      a0, 2
        li      a1, 0x0
        VALU    0, 17

# MAC COPY
        VMCFG   0, 0x3ff87d15
        VMCFG   4, 0x00045ba8
        li      a0, 2
        li      a1, 0xa041ae9f
        VMAC    5, 0

# MAC CMAC
        VMCFG   6, 0x001c0003
        VMCFG   0, 0x3ffd5c93
        VMCFG   1, 0x00680c50
        VMCFG   2, 0x0004680d
        VMCFG   4, 0x0004427e
        li      a0, 5
        li      a1, 0x2
        VMAC    0, 2

# MAC COPY
        VMCFG   0, 0x00146d89
        VMCFG   4, 0x3ff47560
        li      a0, 100
        li      a1, 0x83d32170
        VMAC    5, 0

# ALU CORR
        VCFG    6, 0x00000001
        VCFG    7, 0x00194ae2
        VCFG    0, 0x3ffc09ed
        VCFG    2, 0x00041959
        VCFG    4, 0x00083ae8
        li      a0, 16
        li      a1, 0x0
        VALU    0, 17

# ALU DESCR
        VCFG    7, 0x0019d0e1
        VCFG    0, 0x00153856
        VCFG    1, 0x022c07e8
        VCFG    4, 0x0004103f
        li      a0, 7
        li      a1, 0x0
        VALU    1, 0

# ALU CORR
        VCFG    6, 0x00150004
        VCFG    7, 0x00dcd000
        VCFG    0, 0x00040f2f
        VCFG    2, 0x00103afe
        VCFG    4, 0x3ff81a95
        li      a0, 2
        li      a1, 0x0
        VALU    0, 17
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC BFLY
        VMCFG   0, 0x00185396
        VMCFG   2, 0x3ff86855
        VMCFG   4, 0x00144188
        li      a0, 8
        li      a1, 0x5e0000
        VMAC    4, 1
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        lw      t2, 4(t0)

# MAC SEARCH
        VMCFG   0, 0x00005b45
        li      a0, 250
        li      a1, 0x255f769a
        VMAC    3, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC COPY
        VMCFG   0, 0x00144823
        VMCFG   4, 0x0014687b
        li      a0, 64
        li      a1, 0x52e9642e
        VMAC    5, 1

# MAC BFLY
        VMCFG   0, 0x000d4284
        VMCFG   1, 0x02780088
        VMCFG   2, 0x3ff86e40
        VMCFG   4, 0x3ffc7461
        li      a0, 4
        li      a1, 0x15d0005
        VMAC    4, 1
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 16(t0)

# MAC SEARCH
        VMCFG   0, 0x00145967
        li      a0, 8
        li      a1, 0x1c23c182
        VMAC    3, 0

# MAC BFLY
        VMCFG   0, 0x3ffc669c
        VMCFG   2, 0x00087def
        VMCFG   4, 0x3ffd4f8d
        VMCFG   5, 0x03580c98
        li      a0, 4
        li      a1, 0x12d0005
        VMAC    4, 0

# ALU CORR
        VCFG    6, 0x00140000
        VCFG    7, 0x00ee18e7
        VCFG    0, 0x00021680
        VCFG    1, 0x00060000
        li      a0, 4
        li      a1, 0x0
        VALU    0, 16

# MAC CMAC
        VMCFG   6, 0x001e0040
        VMCFG   0, 0x000d7b41
        VMCFG   1, 0x02380934
        VMCFG   2, 0x00106c77
        VMCFG   4, 0x000d532d
        VMCFG   5, 0x03800128
        li      a0, 7
        li      a1, 0x2
        VMAC    0, 1

# ALU MIN
        VCFG    0, 0x00103440
        VCFG    2, 0x0000019c
        VCFG    4, 0x0014282c
        li      a0, 250
        li      a1, 0x1
        VALU    5, 2

# MAC CMAC
        VMCFG   6, 0x001d0000
        VMCFG   0, 0x00024e80
        VMCFG   1, 0x00040000
        VMCFG   2, 0x3ff87394
        li      a0, 4
        li      a1, 0x1
        VMAC    0, 3
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU MAX
        VCFG    0, 0x3ffc2d15
        VCFG    2, 0x000404dd
        VCFG    4, 0x000030fc
        li      a0, 64
        li      a1, 0x2
        VALU    4, 2

# MAC CMAC
        VMCFG   6, 0x001c000c
        VMCFG   0, 0x00147fc8
        VMCFG   2, 0x000242f0
        VMCFG   3, 0x00030000
        VMCFG   4, 0x000c5b01
        li      a0, 100
        li      a1, 0x4
        VMAC    0, 1

# ALU THR
        VCFG    0, 0x000d0d5c
        VCFG    1, 0x00780d48
        VCFG    4, 0x3ff81ec5
        li      a0, 250
        li      a1, 0x1c2ba
        VALU    6, 0

# MAC MAG2
        VMCFG   6, 0x00180003
        VMCFG   0, 0x3ff45181
        VMCFG   4, 0x3ff568cb
        VMCFG   5, 0x003808b8
        li      a0, 512
        li      a1, 0x2
        VMAC    2, 2

# MAC CMAC
        VMCFG   6, 0x0016000c
        VMCFG   0, 0x000078e8
        VMCFG   2, 0x3ff843a5
        VMCFG   4, 0x00086dae
        li      a0, 4
        li      a1, 0x2
        VMAC    0, 2

# ALU MAX
        VCFG    0, 0x0004147a
        VCFG    2, 0x00023104
        VCFG    3, 0x00010000
        VCFG    4, 0x00042d36
        li      a0, 2
        li      a1, 0x0
        VALU    4, 2

# MAC SEARCH
        VMCFG   0, 0x000543e5
        VMCFG   1, 0x027002e4
        li      a0, 250
        li      a1, 0xfab89346
        VMAC    3, 1

# MAC COPY
        VMCFG   0, 0x00027998
        VMCFG   1, 0x00030000
        VMCFG   4, 0x000467cd
        li      a0, 100
        li      a1, 0x496e579e
        VMAC    5, 0
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        nop
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_DMA, MBP_OWNER_MAC

# MAC BFLY
        VMCFG   0, 0x3ff87df3
        VMCFG   2, 0x3ff84518
        VMCFG   4, 0x3ff56a7e
        VMCFG   5, 0x033c076c
        li      a0, 5
        li      a1, 0x1320004
        VMAC    4, 0

# MAC BFLY
        VMCFG   0, 0x3ffd675b
        VMCFG   1, 0x01c40610
        VMCFG   2, 0x3ffc5129
        VMCFG   4, 0x3ff542f4
        VMCFG   5, 0x01b801b8
        li      a0, 2
        li      a1, 0x1b00005
        VMAC    4, 1

# MAC SEARCH
        VMCFG   0, 0x00047073
        li      a0, 2
        li      a1, 0x8efe314b
        VMAC    3, 1

# ALU DESCR
        VCFG    7, 0x0044bb1d
        VCFG    0, 0x001004c9
        VCFG    4, 0x00093269
        VCFG    5, 0x01a40104
        li      a0, 64
        li      a1, 0x0
        VALU    1, 0
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)

# ALU MIN
        VCFG    0, 0x000437e3
        VCFG    2, 0x00081d02
        VCFG    4, 0x00142c0d
        li      a0, 4
        li      a1, 0x3
        VALU    5, 2

# ALU MIN
        VCFG    0, 0x3ff405c5
        VCFG    2, 0x00013d00
        VCFG    3, 0x01e80bec
        VCFG    4, 0x00021fb4
        VCFG    5, 0x000c0000
        li      a0, 4
        li      a1, 0x3
        VALU    5, 2

# MAC SEARCH
        VMCFG   0, 0x00084633
        li      a0, 64
        li      a1, 0xefb814ca
        VMAC    3, 1
# MAC bank lent to the DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        nop
        nop
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC

# ALU CORR
        VCFG    6, 0x00100020
        VCFG    7, 0x0044f2ed
        VCFG    0, 0x3ff4231c
        VCFG    2, 0x0002152e
        VCFG    3, 0x00070000
        VCFG    4, 0x3ff80237
        li      a0, 3
        li      a1, 0x0
        VALU    0, 17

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
