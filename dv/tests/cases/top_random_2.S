# ============================================================================
# top_random_2.S  Random ALU instructions, seed 2
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100

        .text
        .globl  main
main:
        mv      s0, ra
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU

# THR
        VCFG    0, 0x3ff40124
        VCFG    4, 0x00042dc8
        li      a0, 4
        li      a1, 0x1019f
        VALU    6, 0

# CORR
        VCFG    6, 0x00010000
        VCFG    7, 0x00ee8d7e
        VCFG    0, 0x3ff93f51
        VCFG    1, 0x01b80e44
        VCFG    2, 0x000523bc
        VCFG    3, 0x01e403b0
        li      a0, 33
        li      a1, 0x0
        VALU    0, 17

# DESCR
        VCFG    7, 0x00ffa9b9
        VCFG    0, 0x001415d1
        VCFG    4, 0x00100d44
        li      a0, 64
        li      a1, 0x0
        VALU    1, 0

# MAX
        VCFG    0, 0x001027ff
        VCFG    2, 0x00103b53
        VCFG    4, 0x00101ec0
        li      a0, 33
        li      a1, 0x3
        VALU    4, 2

# DESCR
        VCFG    7, 0x00d08f1b
        VCFG    0, 0x00042894
        VCFG    4, 0x001019e7
        li      a0, 5
        li      a1, 0x0
        VALU    1, 0

# CORR
        VCFG    6, 0x00040048
        VCFG    7, 0x005769da
        VCFG    0, 0x00082365
        VCFG    4, 0x000218bd
        VCFG    5, 0x00010000
        li      a0, 5
        li      a1, 0x0
        VALU    0, 3

# THR
        VCFG    0, 0x00041d88
        VCFG    4, 0x000401d1
        li      a0, 4
        li      a1, 0xfab5
        VALU    6, 0

# SUB
        VCFG    0, 0x0004214e
        VCFG    2, 0x00041bf0
        VCFG    4, 0x000509be
        VCFG    5, 0x017c085c
        li      a0, 2
        li      a1, 0x0
        VALU    3, 2

# MAX
        VCFG    0, 0x0002039e
        VCFG    1, 0x000b0000
        VCFG    2, 0x00111508
        VCFG    3, 0x002c04ec
        VCFG    4, 0x3ff43176
        li      a0, 5
        li      a1, 0x0
        VALU    4, 2

# SUB
        VCFG    0, 0x00042e54
        VCFG    2, 0x00041c93
        VCFG    4, 0x3ffc049a
        li      a0, 5
        li      a1, 0x2
        VALU    3, 2

# ADD
        VCFG    0, 0x000c2112
        VCFG    2, 0x00021e82
        VCFG    3, 0x00020000
        VCFG    4, 0x00143101
        li      a0, 16
        li      a1, 0x1
        VALU    2, 2

# MIN
        VCFG    0, 0x3ff9186a
        VCFG    1, 0x01240868
        VCFG    2, 0x3ff902c8
        VCFG    3, 0x01a80290
        VCFG    4, 0x000437b5
        li      a0, 3
        li      a1, 0x2
        VALU    5, 2

# SUB
        VCFG    0, 0x00020e86
        VCFG    1, 0x00080000
        VCFG    2, 0x00013621
        VCFG    3, 0x030c0364
        VCFG    4, 0x00082de1
        li      a0, 5
        li      a1, 0x1
        VALU    3, 2

# CORR
        VCFG    6, 0x000b0080
        VCFG    7, 0x00a9cd83
        VCFG    0, 0x3ffc309f
        VCFG    4, 0x00040bba
        li      a0, 2
        li      a1, 0x0
        VALU    0, 3

# CORR
        VCFG    6, 0x00130001
        VCFG    7, 0x00c67c87
        VCFG    0, 0x00042e72
        VCFG    4, 0x00021ed3
        VCFG    5, 0x00080000
        li      a0, 250
        li      a1, 0x0
        VALU    0, 16

# DESCR
        VCFG    7, 0x004e4a4f
        VCFG    0, 0x00041703
        VCFG    4, 0x000803b4
        li      a0, 2
        li      a1, 0x0
        VALU    1, 0

# CORR
        VCFG    6, 0x00070008
        VCFG    7, 0x009dd5a9
        VCFG    0, 0x00002c83
        VCFG    4, 0x000430ca
        li      a0, 8
        li      a1, 0x0
        VALU    0, 16

# MAX
        VCFG    0, 0x00153a84
        VCFG    1, 0x038807a4
        VCFG    2, 0x3ff80fbf
        VCFG    4, 0x000c1ca1
        li      a0, 33
        li      a1, 0x2
        VALU    4, 2

# CORR
        VCFG    6, 0x00050080
        VCFG    7, 0x00d15ed4
        VCFG    0, 0x00041b64
        VCFG    4, 0x00153d4e
        VCFG    5, 0x00a80ce4
        li      a0, 64
        li      a1, 0x0
        VALU    0, 19

# CORR
        VCFG    6, 0x001c0010
        VCFG    7, 0x00497811
        VCFG    0, 0x00020313
        VCFG    1, 0x00070000
        VCFG    4, 0x0009293f
        VCFG    5, 0x02e40838
        li      a0, 7
        li      a1, 0x0
        VALU    0, 16

# CORR
        VCFG    6, 0x001d0002
        VCFG    7, 0x000785c4
        VCFG    0, 0x3ff815c6
        VCFG    2, 0x00040f70
        VCFG    4, 0x000d3d56
        VCFG    5, 0x02e00bb0
        li      a0, 5
        li      a1, 0x0
        VALU    0, 17

# SUB
        VCFG    0, 0x00083ce3
        VCFG    2, 0x3ff8105f
        VCFG    4, 0x00152a0d
        VCFG    5, 0x02ec0774
        li      a0, 250
        li      a1, 0x1
        VALU    3, 2

# CORR
        VCFG    6, 0x00180001
        VCFG    7, 0x00c45a29
        VCFG    0, 0x000c1620
        VCFG    4, 0x3ff42469
        li      a0, 5
        li      a1, 0x0
        VALU    0, 0

# MAX
        VCFG    0, 0x00040b35
        VCFG    2, 0x00022218
        VCFG    3, 0x00090000
        VCFG    4, 0x00101ab7
        li      a0, 64
        li      a1, 0x3
        VALU    4, 2

# DESCR
        VCFG    7, 0x002c7794
        VCFG    0, 0x3ff8382b
        VCFG    4, 0x000421bb
        li      a0, 3
        li      a1, 0x0
        VALU    1, 0

# THR
        VCFG    0, 0x0002100e
        VCFG    1, 0x00080000
        VCFG    4, 0x00142c3c
        li      a0, 4096
        li      a1, 0x9f96
        VALU    6, 0

# CORR
        VCFG    6, 0x00130080
        VCFG    7, 0x00d309f0
        VCFG    0, 0x3ffd3c06
        VCFG    1, 0x02800a74
        VCFG    4, 0x000416bd
        li      a0, 4
        li      a1, 0x0
        VALU    0, 19

# SUB
        VCFG    0, 0x0002376d
        VCFG    1, 0x00090000
        VCFG    2, 0x00042394
        VCFG    4, 0x000206d6
        VCFG    5, 0x00060000
        li      a0, 250
        li      a1, 0x2
        VALU    3, 2

# MAX
        VCFG    0, 0x000c2ec1
        VCFG    2, 0x001016e8
        VCFG    4, 0x3ffc0516
        li      a0, 8
        li      a1, 0x3
        VALU    4, 2

# DESCR
        VCFG    7, 0x002f7213
        VCFG    0, 0x00040776
        VCFG    4, 0x001517a5
        VCFG    5, 0x029c060c
        li      a0, 250
        li      a1, 0x0
        VALU    1, 0

# THR
        VCFG    0, 0x3ff82f7c
        VCFG    4, 0x3ffd37f9
        VCFG    5, 0x038807a0
        li      a0, 512
        li      a1, 0x4a69
        VALU    6, 0

# SUB
        VCFG    0, 0x0005124b
        VCFG    1, 0x03800020
        VCFG    2, 0x3ff53939
        VCFG    3, 0x019808a8
        VCFG    4, 0x00042b83
        li      a0, 2
        li      a1, 0x2
        VALU    3, 2

# MIN
        VCFG    0, 0x3ff9242d
        VCFG    1, 0x01780400
        VCFG    2, 0x00090645
        VCFG    3, 0x02dc03d4
        VCFG    4, 0x000211f9
        VCFG    5, 0x000b0000
        li      a0, 4
        li      a1, 0x2
        VALU    5, 2

# MAX
        VCFG    0, 0x00041ad1
        VCFG    2, 0x3ff40ca0
        VCFG    4, 0x00052e25
        VCFG    5, 0x03240c40
        li      a0, 7
        li      a1, 0x2
        VALU    4, 2

# SUB
        VCFG    0, 0x0010356b
        VCFG    2, 0x00142e7c
        VCFG    4, 0x0002141a
        VCFG    5, 0x00080000
        li      a0, 100
        li      a1, 0x3
        VALU    3, 2

# CORR
        VCFG    6, 0x00100040
        VCFG    7, 0x0059c39f
        VCFG    0, 0x00050703
        VCFG    1, 0x013006d4
        VCFG    4, 0x00013436
        VCFG    5, 0x03bc00c8
        li      a0, 7
        li      a1, 0x0
        VALU    0, 19

# ADD
        VCFG    0, 0x001431ee
        VCFG    2, 0x00020acd
        VCFG    3, 0x00010000
        VCFG    4, 0x0008247a
        li      a0, 64
        li      a1, 0x1
        VALU    2, 2

# MIN
        VCFG    0, 0x000426e3
        VCFG    2, 0x3ffc1c9a
        VCFG    4, 0x00140537
        li      a0, 3
        li      a1, 0x0
        VALU    5, 2

# THR
        VCFG    0, 0x3ff8042c
        VCFG    4, 0x000c232d
        li      a0, 5
        li      a1, 0x15cd0
        VALU    6, 0

# THR
        VCFG    0, 0x00040353
        VCFG    4, 0x000226cb
        VCFG    5, 0x00040000
        li      a0, 33
        li      a1, 0xea99
        VALU    6, 0

# ADD
        VCFG    0, 0x00101187
        VCFG    2, 0x0008349f
        VCFG    4, 0x00040644
        li      a0, 250
        li      a1, 0x2
        VALU    2, 2

# CORR
        VCFG    6, 0x000d0048
        VCFG    7, 0x005306ea
        VCFG    0, 0x000c0229
        VCFG    4, 0x3ff82114
        li      a0, 3
        li      a1, 0x0
        VALU    0, 19

# THR
        VCFG    0, 0x3ffd3a29
        VCFG    1, 0x02180898
        VCFG    4, 0x00080dc0
        li      a0, 512
        li      a1, 0x1020
        VALU    6, 0

# CORR
        VCFG    6, 0x001e0005
        VCFG    7, 0x009d7af5
        VCFG    0, 0x00111492
        VCFG    1, 0x01d40310
        VCFG    2, 0x3ff42ace
        VCFG    4, 0x00050c2d
        VCFG    5, 0x02f809ac
        li      a0, 33
        li      a1, 0x0
        VALU    0, 1

# MIN
        VCFG    0, 0x00023a04
        VCFG    1, 0x00040000
        VCFG    2, 0x00020af8
        VCFG    3, 0x00050000
        VCFG    4, 0x00042d6b
        li      a0, 7
        li      a1, 0x2
        VALU    5, 2

# MAX
        VCFG    0, 0x3ff538e2
        VCFG    1, 0x03200600
        VCFG    2, 0x000228ef
        VCFG    3, 0x00080000
        VCFG    4, 0x00100f52
        li      a0, 100
        li      a1, 0x1
        VALU    4, 2

# MIN
        VCFG    0, 0x3ff81d04
        VCFG    2, 0x00090207
        VCFG    3, 0x024400fc
        VCFG    4, 0x00043c85
        li      a0, 5
        li      a1, 0x2
        VALU    5, 2

# CORR
        VCFG    6, 0x000f0004
        VCFG    7, 0x008858a9
        VCFG    0, 0x0004301d
        VCFG    2, 0x00020767
        VCFG    3, 0x00070000
        VCFG    4, 0x00041ba9
        li      a0, 33
        li      a1, 0x0
        VALU    0, 17

# CORR
        VCFG    6, 0x000e0080
        VCFG    7, 0x000784ec
        VCFG    0, 0x00042489
        VCFG    4, 0x00091158
        VCFG    5, 0x022c00c4
        li      a0, 512
        li      a1, 0x0
        VALU    0, 19

# CORR
        VCFG    6, 0x00020040
        VCFG    7, 0x00a91838
        VCFG    0, 0x00052d94
        VCFG    1, 0x02d80c38
        VCFG    4, 0x00043b81
        li      a0, 4
        li      a1, 0x0
        VALU    0, 19

# THR
        VCFG    0, 0x001404cb
        VCFG    4, 0x00021043
        VCFG    5, 0x00070000
        li      a0, 250
        li      a1, 0x1e9a5
        VALU    6, 0

# CORR
        VCFG    6, 0x001b0080
        VCFG    7, 0x003d6806
        VCFG    0, 0x00042170
        VCFG    4, 0x000205ce
        VCFG    5, 0x000b0000
        li      a0, 3
        li      a1, 0x0
        VALU    0, 19

# MIN
        VCFG    0, 0x00022229
        VCFG    1, 0x00020000
        VCFG    2, 0x001501a5
        VCFG    3, 0x00d401a4
        VCFG    4, 0x000438fe
        li      a0, 100
        li      a1, 0x3
        VALU    5, 2

# MAX
        VCFG    0, 0x000215d8
        VCFG    1, 0x00010000
        VCFG    2, 0x00100dff
        VCFG    4, 0x00003e45
        li      a0, 4
        li      a1, 0x3
        VALU    4, 2

# ADD
        VCFG    0, 0x00041d30
        VCFG    2, 0x000c3e27
        VCFG    4, 0x00080d89
        li      a0, 4
        li      a1, 0x2
        VALU    2, 2

# ADD
        VCFG    0, 0x00043da6
        VCFG    2, 0x00051a23
        VCFG    3, 0x03d40918
        VCFG    4, 0x00080eec
        li      a0, 250
        li      a1, 0x3
        VALU    2, 2

# CORR
        VCFG    6, 0x001d0040
        VCFG    7, 0x00ef9720
        VCFG    0, 0x3ff83382
        VCFG    4, 0x00082c60
        li      a0, 5
        li      a1, 0x0
        VALU    0, 19

# SUB
        VCFG    0, 0x3ffc0b29
        VCFG    2, 0x00091b12
        VCFG    3, 0x02b00a60
        VCFG    4, 0x00102586
        li      a0, 33
        li      a1, 0x3
        VALU    3, 2

# THR
        VCFG    0, 0x0000305e
        VCFG    4, 0x00042698
        li      a0, 16
        li      a1, 0x10ee2
        VALU    6, 0

# DESCR
        VCFG    7, 0x009ae21e
        VCFG    0, 0x3ff93c47
        VCFG    1, 0x00bc0bf4
        VCFG    4, 0x00142f5d
        li      a0, 8
        li      a1, 0x0
        VALU    1, 0

# Results out
        WAIT_RETIRED 60
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
