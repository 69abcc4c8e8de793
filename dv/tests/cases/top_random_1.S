# ============================================================================
# top_random_1.S  Random ALU instructions, seed 1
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

# CORR
        VCFG    6, 0x000d0005
        VCFG    7, 0x000741c7
        VCFG    0, 0x3ff81dd9
        VCFG    2, 0x00042e40
        VCFG    4, 0x000902e5
        VCFG    5, 0x026401a0
        li      a0, 33
        li      a1, 0x0
        VALU    0, 17

# CORR
        VCFG    6, 0x001b0040
        VCFG    7, 0x008712b8
        VCFG    0, 0x00110a22
        VCFG    1, 0x03d007ec
        VCFG    4, 0x00092556
        VCFG    5, 0x02bc0380
        li      a0, 2
        li      a1, 0x0
        VALU    0, 3

# SUB
        VCFG    0, 0x000c23de
        VCFG    2, 0x00140d81
        VCFG    4, 0x00001613
        li      a0, 64
        li      a1, 0x1
        VALU    3, 2

# CORR
        VCFG    6, 0x001e0040
        VCFG    7, 0x00cc22af
        VCFG    0, 0x00002589
        VCFG    4, 0x00003bfd
        li      a0, 64
        li      a1, 0x0
        VALU    0, 19

# CORR
        VCFG    6, 0x0001000c
        VCFG    7, 0x004efbc8
        VCFG    0, 0x3ff40c98
        VCFG    2, 0x00041743
        VCFG    4, 0x0008376d
        li      a0, 64
        li      a1, 0x0
        VALU    0, 17

# DESCR
        VCFG    7, 0x007589a8
        VCFG    0, 0x0000302e
        VCFG    4, 0x00141422
        li      a0, 100
        li      a1, 0x0
        VALU    1, 0

# CORR
        VCFG    6, 0x001a0020
        VCFG    7, 0x005b5696
        VCFG    0, 0x00041a98
        VCFG    4, 0x00040758
        li      a0, 8
        li      a1, 0x0
        VALU    0, 16

# THR
        VCFG    0, 0x00001241
        VCFG    4, 0x00020077
        VCFG    5, 0x00080000
        li      a0, 64
        li      a1, 0x213c
        VALU    6, 0

# MAX
        VCFG    0, 0x00052522
        VCFG    1, 0x01480414
        VCFG    2, 0x000008bb
        VCFG    4, 0x000c1e8c
        li      a0, 100
        li      a1, 0x2
        VALU    4, 2

# CORR
        VCFG    6, 0x000c0005
        VCFG    7, 0x0040e2a2
        VCFG    0, 0x001426b0
        VCFG    2, 0x3ff810aa
        VCFG    4, 0x3ff930b9
        VCFG    5, 0x009c0090
        li      a0, 7
        li      a1, 0x0
        VALU    0, 17

# CORR
        VCFG    6, 0x00010004
        VCFG    7, 0x00936aa4
        VCFG    0, 0x00003da4
        VCFG    2, 0x000226c9
        VCFG    3, 0x00030000
        VCFG    4, 0x000c1243
        li      a0, 5
        li      a1, 0x0
        VALU    0, 17

# THR
        VCFG    0, 0x000206f6
        VCFG    1, 0x000a0000
        VCFG    4, 0x3ff42ebf
        li      a0, 16
        li      a1, 0x8585
        VALU    6, 0

# SUB
        VCFG    0, 0x3ff81636
        VCFG    2, 0x00002c7b
        VCFG    4, 0x0011054d
        VCFG    5, 0x00200534
        li      a0, 8
        li      a1, 0x1
        VALU    3, 2

# MAX
        VCFG    0, 0x000c2315
        VCFG    2, 0x00140b00
        VCFG    4, 0x00003f81
        li      a0, 8
        li      a1, 0x2
        VALU    4, 2

# MAX
        VCFG    0, 0x3ffd173a
        VCFG    1, 0x020c05e0
        VCFG    2, 0x000d0ed1
        VCFG    3, 0x00fc0de0
        VCFG    4, 0x00102454
        li      a0, 4
        li      a1, 0x1
        VALU    4, 2

# MAX
        VCFG    0, 0x3ff50e03
        VCFG    1, 0x02640c80
        VCFG    2, 0x0002129d
        VCFG    3, 0x00040000
        VCFG    4, 0x3ffc3975
        li      a0, 16
        li      a1, 0x1
        VALU    4, 2

# THR
        VCFG    0, 0x000402ef
        VCFG    4, 0x00042603
        li      a0, 2
        li      a1, 0xcad
        VALU    6, 0

# MAX
        VCFG    0, 0x00051945
        VCFG    1, 0x037c060c
        VCFG    2, 0x000c281b
        VCFG    4, 0x3ffc3334
        li      a0, 33
        li      a1, 0x1
        VALU    4, 2

# THR
        VCFG    0, 0x3ffc1cc0
        VCFG    4, 0x00023e96
        VCFG    5, 0x000a0000
        li      a0, 2
        li      a1, 0x147ef
        VALU    6, 0

# CORR
        VCFG    6, 0x00100048
        VCFG    7, 0x003534cc
        VCFG    0, 0x000901db
        VCFG    1, 0x0178014c
        VCFG    4, 0x00023ad8
        VCFG    5, 0x00020000
        li      a0, 64
        li      a1, 0x0
        VALU    0, 19

# DESCR
        VCFG    7, 0x00caf078
        VCFG    0, 0x000c17dd
        VCFG    4, 0x00152ba2
        VCFG    5, 0x02840940
        li      a0, 4
        li      a1, 0x0
        VALU    1, 0

# CORR
        VCFG    6, 0x00040008
        VCFG    7, 0x000581f2
        VCFG    0, 0x000c0b7e
        VCFG    4, 0x0004233a
        li      a0, 5
        li      a1, 0x0
        VALU    0, 0

# MAX
        VCFG    0, 0x00152acc
        VCFG    1, 0x036809a0
        VCFG    2, 0x00020104
        VCFG    3, 0x00030000
        VCFG    4, 0x3ff43692
        li      a0, 4
        li      a1, 0x2
        VALU    4, 2

# MIN
        VCFG    0, 0x00001e4b
        VCFG    2, 0x00143801
        VCFG    4, 0x00142e81
        li      a0, 2
        li      a1, 0x2
        VALU    5, 2

# ADD
        VCFG    0, 0x000401fe
        VCFG    2, 0x3ff4146c
        VCFG    4, 0x0004284a
        li      a0, 33
        li      a1, 0x3
        VALU    2, 2

# MIN
        VCFG    0, 0x00022e06
        VCFG    1, 0x00060000
        VCFG    2, 0x00001739
        VCFG    4, 0x0011388e
        VCFG    5, 0x02cc07a8
        li      a0, 3
        li      a1, 0x3
        VALU    5, 2

# MIN
        VCFG    0, 0x00143bcc
        VCFG    2, 0x0009155d
        VCFG    3, 0x014404c4
        VCFG    4, 0x3ffc2549
        li      a0, 4096
        li      a1, 0x0
        VALU    5, 2

# CORR
        VCFG    6, 0x000b0048
        VCFG    7, 0x006d3fad
        VCFG    0, 0x3ff53c51
        VCFG    1, 0x02ec0c1c
        VCFG    4, 0x3ff80b22
        li      a0, 100
        li      a1, 0x0
        VALU    0, 19

# CORR
        VCFG    6, 0x00060008
        VCFG    7, 0x00e9b161
        VCFG    0, 0x0002329f
        VCFG    1, 0x000a0000
        VCFG    4, 0x00080c3c
        li      a0, 2
        li      a1, 0x0
        VALU    0, 16

# MAX
        VCFG    0, 0x00043dcc
        VCFG    2, 0x3ff813c7
        VCFG    4, 0x000c07f1
        li      a0, 33
        li      a1, 0x3
        VALU    4, 2

# CORR
        VCFG    6, 0x00010040
        VCFG    7, 0x009b0a68
        VCFG    0, 0x000d330c
        VCFG    1, 0x00dc02c4
        VCFG    4, 0x000209f4
        VCFG    5, 0x00050000
        li      a0, 64
        li      a1, 0x0
        VALU    0, 3

# CORR
        VCFG    6, 0x001a000c
        VCFG    7, 0x00c4e199
        VCFG    0, 0x3ff92557
        VCFG    1, 0x00d80488
        VCFG    2, 0x0002306c
        VCFG    3, 0x00020000
        VCFG    4, 0x0000145e
        li      a0, 4
        li      a1, 0x0
        VALU    0, 1

# CORR
        VCFG    6, 0x00160080
        VCFG    7, 0x0052dd34
        VCFG    0, 0x00020e62
        VCFG    1, 0x000c0000
        VCFG    4, 0x00141cc7
        li      a0, 7
        li      a1, 0x0
        VALU    0, 3

# CORR
        VCFG    6, 0x00000020
        VCFG    7, 0x00a2b249
        VCFG    0, 0x0014265d
        VCFG    4, 0x00101d16
        li      a0, 16
        li      a1, 0x0
        VALU    0, 0

# CORR
        VCFG    6, 0x00000010
        VCFG    7, 0x00945008
        VCFG    0, 0x3ff82ac0
        VCFG    4, 0x3ff4022a
        li      a0, 250
        li      a1, 0x0
        VALU    0, 0

# THR
        VCFG    0, 0x000034fe
        VCFG    4, 0x3ff808a5
        li      a0, 250
        li      a1, 0x1546
        VALU    6, 0

# CORR
        VCFG    6, 0x00130080
        VCFG    7, 0x00d53dde
        VCFG    0, 0x00051856
        VCFG    1, 0x03c00828
        VCFG    4, 0x00052287
        VCFG    5, 0x0364011c
        li      a0, 7
        li      a1, 0x0
        VALU    0, 19

# MAX
        VCFG    0, 0x000c09bd
        VCFG    2, 0x00092e81
        VCFG    3, 0x00f80e2c
        VCFG    4, 0x00051987
        VCFG    5, 0x02f4077c
        li      a0, 64
        li      a1, 0x0
        VALU    4, 2

# CORR
        VCFG    6, 0x000e0010
        VCFG    7, 0x006653c3
        VCFG    0, 0x000d0b15
        VCFG    1, 0x038009c4
        VCFG    2, 0x000c37d0
        VCFG    4, 0x00041ce2
        li      a0, 512
        li      a1, 0x0
        VALU    0, 17

# SUB
        VCFG    0, 0x3ff42e31
        VCFG    2, 0x00041862
        VCFG    4, 0x0004046f
        li      a0, 5
        li      a1, 0x1
        VALU    3, 2

# MIN
        VCFG    0, 0x000019c6
        VCFG    2, 0x00022a48
        VCFG    3, 0x00070000
        VCFG    4, 0x000435f9
        li      a0, 16
        li      a1, 0x0
        VALU    5, 2

# ADD
        VCFG    0, 0x3ff40e27
        VCFG    2, 0x000d39f8
        VCFG    3, 0x008409cc
        VCFG    4, 0x00022fd7
        VCFG    5, 0x00040000
        li      a0, 5
        li      a1, 0x3
        VALU    2, 2

# MIN
        VCFG    0, 0x3ff43c77
        VCFG    2, 0x000d191f
        VCFG    3, 0x015c07f0
        VCFG    4, 0x0002017a
        VCFG    5, 0x00020000
        li      a0, 4096
        li      a1, 0x2
        VALU    5, 2

# THR
        VCFG    0, 0x000004df
        VCFG    4, 0x0004107c
        li      a0, 16
        li      a1, 0xc895
        VALU    6, 0

# MAX
        VCFG    0, 0x000c3076
        VCFG    2, 0x00020420
        VCFG    3, 0x00090000
        VCFG    4, 0x00022dd7
        VCFG    5, 0x00020000
        li      a0, 7
        li      a1, 0x0
        VALU    4, 2

# THR
        VCFG    0, 0x3ff80a8d
        VCFG    4, 0x000c27c7
        li      a0, 4
        li      a1, 0xc488
        VALU    6, 0

# CORR
        VCFG    6, 0x00030080
        VCFG    7, 0x008c0354
        VCFG    0, 0x00081d92
        VCFG    4, 0x0004288c
        li      a0, 100
        li      a1, 0x0
        VALU    0, 3

# MAX
        VCFG    0, 0x3ff8016f
        VCFG    2, 0x00021f03
        VCFG    3, 0x00090000
        VCFG    4, 0x00043a01
        li      a0, 4096
        li      a1, 0x0
        VALU    4, 2

# CORR
        VCFG    6, 0x00010048
        VCFG    7, 0x00451e07
        VCFG    0, 0x000209a8
        VCFG    1, 0x00020000
        VCFG    4, 0x0002285a
        VCFG    5, 0x00010000
        li      a0, 4
        li      a1, 0x0
        VALU    0, 3

# SUB
        VCFG    0, 0x00022692
        VCFG    1, 0x00090000
        VCFG    2, 0x3ffd3b44
        VCFG    3, 0x03240958
        VCFG    4, 0x000200f7
        VCFG    5, 0x00080000
        li      a0, 16
        li      a1, 0x2
        VALU    3, 2

# CORR
        VCFG    6, 0x001a0001
        VCFG    7, 0x00932d04
        VCFG    0, 0x00022a09
        VCFG    1, 0x000b0000
        VCFG    2, 0x3ffc3b48
        VCFG    4, 0x0015009c
        VCFG    5, 0x02140020
        li      a0, 16
        li      a1, 0x0
        VALU    0, 17

# SUB
        VCFG    0, 0x00101e88
        VCFG    2, 0x3ff83280
        VCFG    4, 0x0004244e
        li      a0, 100
        li      a1, 0x3
        VALU    3, 2

# MIN
        VCFG    0, 0x00000bd8
        VCFG    2, 0x00102ae4
        VCFG    4, 0x000410ee
        li      a0, 7
        li      a1, 0x2
        VALU    5, 2

# MAX
        VCFG    0, 0x3ff4119a
        VCFG    2, 0x00143880
        VCFG    4, 0x0008085f
        li      a0, 3
        li      a1, 0x3
        VALU    4, 2

# MAX
        VCFG    0, 0x00020914
        VCFG    1, 0x00080000
        VCFG    2, 0x000928d4
        VCFG    3, 0x026c07e4
        VCFG    4, 0x00003bbf
        li      a0, 5
        li      a1, 0x3
        VALU    4, 2

# CORR
        VCFG    6, 0x00180000
        VCFG    7, 0x007cb100
        VCFG    0, 0x00021d9e
        VCFG    1, 0x00090000
        li      a0, 7
        li      a1, 0x0
        VALU    0, 16

# ADD
        VCFG    0, 0x00140a19
        VCFG    2, 0x0014190a
        VCFG    4, 0x00142d10
        li      a0, 7
        li      a1, 0x0
        VALU    2, 2

# MAX
        VCFG    0, 0x00052e69
        VCFG    1, 0x03680bc4
        VCFG    2, 0x3ffc1d77
        VCFG    4, 0x00003096
        li      a0, 33
        li      a1, 0x1
        VALU    4, 2

# THR
        VCFG    0, 0x00100ac4
        VCFG    4, 0x00042f7a
        li      a0, 33
        li      a1, 0x17d93
        VALU    6, 0

# THR
        VCFG    0, 0x3ff42930
        VCFG    4, 0x3ff81840
        li      a0, 4
        li      a1, 0x17897
        VALU    6, 0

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
