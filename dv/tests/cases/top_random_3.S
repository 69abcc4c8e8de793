# ============================================================================
# top_random_3.S  Random ALU instructions, seed 3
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
        VCFG    6, 0x00040080
        VCFG    7, 0x00e8a852
        VCFG    0, 0x000c177f
        VCFG    4, 0x00110f92
        VCFG    5, 0x02380d60
        li      a0, 100
        li      a1, 0x0
        VALU    0, 3

# CORR
        VCFG    6, 0x00040000
        VCFG    7, 0x00f51e87
        VCFG    0, 0x000c30fe
        VCFG    2, 0x000c1f20
        li      a0, 4
        li      a1, 0x0
        VALU    0, 17

# CORR
        VCFG    6, 0x00060010
        VCFG    7, 0x007eb0ad
        VCFG    0, 0x00013ef5
        VCFG    1, 0x03800c74
        VCFG    4, 0x3ff81c59
        li      a0, 100
        li      a1, 0x0
        VALU    0, 16

# ADD
        VCFG    0, 0x00002538
        VCFG    2, 0x3ffc3354
        VCFG    4, 0x0008188b
        li      a0, 8
        li      a1, 0x2
        VALU    2, 2

# CORR
        VCFG    6, 0x00040010
        VCFG    7, 0x0026988f
        VCFG    0, 0x000223ce
        VCFG    1, 0x00070000
        VCFG    4, 0x00023c16
        VCFG    5, 0x00010000
        li      a0, 250
        li      a1, 0x0
        VALU    0, 16

# THR
        VCFG    0, 0x00022101
        VCFG    1, 0x00090000
        VCFG    4, 0x3ff81954
        li      a0, 2
        li      a1, 0x768
        VALU    6, 0

# DESCR
        VCFG    7, 0x00505732
        VCFG    0, 0x00042c16
        VCFG    4, 0x00143c5b
        li      a0, 4096
        li      a1, 0x0
        VALU    1, 0

# MIN
        VCFG    0, 0x000c09b2
        VCFG    2, 0x00042d49
        VCFG    4, 0x3ffc10a4
        li      a0, 512
        li      a1, 0x2
        VALU    5, 2

# DESCR
        VCFG    7, 0x00775c30
        VCFG    0, 0x3ffc38ec
        VCFG    4, 0x000401f0
        li      a0, 250
        li      a1, 0x0
        VALU    1, 0

# DESCR
        VCFG    7, 0x002d6b76
        VCFG    0, 0x3ffc0bd0
        VCFG    4, 0x000c299c
        li      a0, 7
        li      a1, 0x0
        VALU    1, 0

# MAX
        VCFG    0, 0x0000389e
        VCFG    2, 0x00050d2e
        VCFG    3, 0x037c0a64
        VCFG    4, 0x00022aae
        VCFG    5, 0x00060000
        li      a0, 4096
        li      a1, 0x2
        VALU    4, 2

# MIN
        VCFG    0, 0x00051890
        VCFG    1, 0x00480878
        VCFG    2, 0x3ff53e17
        VCFG    3, 0x00c40dd0
        VCFG    4, 0x00010d82
        VCFG    5, 0x00b00ce4
        li      a0, 512
        li      a1, 0x3
        VALU    5, 2

# THR
        VCFG    0, 0x3ff927d6
        VCFG    1, 0x013006b4
        VCFG    4, 0x3ff804fd
        li      a0, 64
        li      a1, 0x1dbdf
        VALU    6, 0

# CORR
        VCFG    6, 0x000e0020
        VCFG    7, 0x0074e868
        VCFG    0, 0x0000193f
        VCFG    2, 0x0008022d
        VCFG    4, 0x000c33d7
        li      a0, 100
        li      a1, 0x0
        VALU    0, 17

# CORR
        VCFG    6, 0x00030005
        VCFG    7, 0x00becbde
        VCFG    0, 0x000217a6
        VCFG    1, 0x00050000
        VCFG    4, 0x00142d3d
        li      a0, 512
        li      a1, 0x0
        VALU    0, 16

# CORR
        VCFG    6, 0x00160000
        VCFG    7, 0x001f49e0
        VCFG    0, 0x0004057b
        VCFG    2, 0x000d2557
        VCFG    3, 0x03b8020c
        li      a0, 7
        li      a1, 0x0
        VALU    0, 17

# MIN
        VCFG    0, 0x00140d89
        VCFG    2, 0x000211c1
        VCFG    3, 0x00010000
        VCFG    4, 0x000423fc
        li      a0, 7
        li      a1, 0x2
        VALU    5, 2

# SUB
        VCFG    0, 0x3ffd05fe
        VCFG    1, 0x0094059c
        VCFG    2, 0x3ff439bb
        VCFG    4, 0x00081a85
        li      a0, 4096
        li      a1, 0x3
        VALU    3, 2

# CORR
        VCFG    6, 0x00020002
        VCFG    7, 0x009abc3e
        VCFG    0, 0x00143c2b
        VCFG    4, 0x00042dcf
        li      a0, 512
        li      a1, 0x0
        VALU    0, 16

# CORR
        VCFG    6, 0x001d0048
        VCFG    7, 0x0037f961
        VCFG    0, 0x3ff4024a
        VCFG    4, 0x00082da0
        li      a0, 8
        li      a1, 0x0
        VALU    0, 19

# THR
        VCFG    0, 0x00041c0b
        VCFG    4, 0x3ffc334c
        li      a0, 64
        li      a1, 0x7c5d
        VALU    6, 0

# ADD
        VCFG    0, 0x00000c06
        VCFG    2, 0x0005120a
        VCFG    3, 0x02bc01f0
        VCFG    4, 0x00003f6b
        li      a0, 16
        li      a1, 0x0
        VALU    2, 2

# CORR
        VCFG    6, 0x000f0080
        VCFG    7, 0x00bfbc2a
        VCFG    0, 0x00022a60
        VCFG    1, 0x00010000
        VCFG    4, 0x00041279
        li      a0, 2
        li      a1, 0x0
        VALU    0, 19

# CORR
        VCFG    6, 0x00190010
        VCFG    7, 0x008e7fdf
        VCFG    0, 0x00041c02
        VCFG    2, 0x3ff80523
        VCFG    4, 0x3ff42f7a
        li      a0, 512
        li      a1, 0x0
        VALU    0, 1

# MAX
        VCFG    0, 0x00101e2d
        VCFG    2, 0x0004245c
        VCFG    4, 0x000939df
        VCFG    5, 0x009c095c
        li      a0, 4
        li      a1, 0x0
        VALU    4, 2

# THR
        VCFG    0, 0x000d2d9f
        VCFG    1, 0x01f40cdc
        VCFG    4, 0x3ff51474
        VCFG    5, 0x017c03d0
        li      a0, 16
        li      a1, 0xded3
        VALU    6, 0

# CORR
        VCFG    6, 0x000d0080
        VCFG    7, 0x00d5a91d
        VCFG    0, 0x000030e3
        VCFG    4, 0x00041cce
        li      a0, 4096
        li      a1, 0x0
        VALU    0, 19

# SUB
        VCFG    0, 0x00080611
        VCFG    2, 0x000415fd
        VCFG    4, 0x0000312d
        li      a0, 250
        li      a1, 0x1
        VALU    3, 2

# SUB
        VCFG    0, 0x00022127
        VCFG    1, 0x00050000
        VCFG    2, 0x3ff40ac5
        VCFG    4, 0x00023df5
        VCFG    5, 0x00060000
        li      a0, 16
        li      a1, 0x0
        VALU    3, 2

# CORR
        VCFG    6, 0x00140002
        VCFG    7, 0x004656c0
        VCFG    0, 0x00023e07
        VCFG    1, 0x00020000
        VCFG    2, 0x000c1319
        VCFG    4, 0x3ffc0bca
        li      a0, 100
        li      a1, 0x0
        VALU    0, 17

# CORR
        VCFG    6, 0x001f0040
        VCFG    7, 0x000f3ce8
        VCFG    0, 0x000035d2
        VCFG    4, 0x000024c9
        li      a0, 8
        li      a1, 0x0
        VALU    0, 19

# MAX
        VCFG    0, 0x00001d71
        VCFG    2, 0x000035fb
        VCFG    4, 0x000c25a4
        li      a0, 64
        li      a1, 0x2
        VALU    4, 2

# CORR
        VCFG    6, 0x00110001
        VCFG    7, 0x000db065
        VCFG    0, 0x00040f51
        VCFG    2, 0x00083b54
        VCFG    4, 0x3ff82e57
        li      a0, 64
        li      a1, 0x0
        VALU    0, 17

# MAX
        VCFG    0, 0x0000039b
        VCFG    2, 0x000415ea
        VCFG    4, 0x3ff42d55
        li      a0, 3
        li      a1, 0x2
        VALU    4, 2

# CORR
        VCFG    6, 0x000a0020
        VCFG    7, 0x0033bb4c
        VCFG    0, 0x3ffc3960
        VCFG    4, 0x00020c42
        VCFG    5, 0x00070000
        li      a0, 4
        li      a1, 0x0
        VALU    0, 16

# THR
        VCFG    0, 0x00022013
        VCFG    1, 0x000c0000
        VCFG    4, 0x00021fbd
        VCFG    5, 0x00040000
        li      a0, 64
        li      a1, 0x1efb0
        VALU    6, 0

# MIN
        VCFG    0, 0x00001e37
        VCFG    2, 0x000224e2
        VCFG    3, 0x000b0000
        VCFG    4, 0x0002319e
        VCFG    5, 0x000a0000
        li      a0, 64
        li      a1, 0x0
        VALU    5, 2

# CORR
        VCFG    6, 0x00140010
        VCFG    7, 0x0058037f
        VCFG    0, 0x00040293
        VCFG    4, 0x3ff43116
        li      a0, 33
        li      a1, 0x0
        VALU    0, 16

# MIN
        VCFG    0, 0x3ff80711
        VCFG    2, 0x0004215d
        VCFG    4, 0x00081525
        li      a0, 4096
        li      a1, 0x0
        VALU    5, 2

# CORR
        VCFG    6, 0x0013000c
        VCFG    7, 0x00752410
        VCFG    0, 0x3ff83e07
        VCFG    4, 0x00052757
        VCFG    5, 0x021005dc
        li      a0, 64
        li      a1, 0x0
        VALU    0, 16

# ADD
        VCFG    0, 0x3ffd3e97
        VCFG    1, 0x01280dac
        VCFG    2, 0x000426b2
        VCFG    4, 0x00021562
        VCFG    5, 0x00070000
        li      a0, 5
        li      a1, 0x1
        VALU    2, 2

# CORR
        VCFG    6, 0x00010000
        VCFG    7, 0x00515f0a
        VCFG    0, 0x000407a7
        li      a0, 33
        li      a1, 0x0
        VALU    0, 16

# MIN
        VCFG    0, 0x00083545
        VCFG    2, 0x00050458
        VCFG    3, 0x02c801f8
        VCFG    4, 0x00021ee4
        VCFG    5, 0x00050000
        li      a0, 5
        li      a1, 0x0
        VALU    5, 2

# DESCR
        VCFG    7, 0x00a10cf5
        VCFG    0, 0x3ffc22ff
        VCFG    4, 0x0002001d
        VCFG    5, 0x00020000
        li      a0, 2
        li      a1, 0x0
        VALU    1, 0

# ADD
        VCFG    0, 0x00020a99
        VCFG    1, 0x00090000
        VCFG    2, 0x00113dcd
        VCFG    3, 0x016c0cd8
        VCFG    4, 0x00002118
        li      a0, 64
        li      a1, 0x3
        VALU    2, 2

# MAX
        VCFG    0, 0x00023ab1
        VCFG    1, 0x00090000
        VCFG    2, 0x3ff81596
        VCFG    4, 0x3ff82b7e
        li      a0, 7
        li      a1, 0x3
        VALU    4, 2

# CORR
        VCFG    6, 0x000a0008
        VCFG    7, 0x00c0b3c2
        VCFG    0, 0x3ff81f96
        VCFG    2, 0x000230bc
        VCFG    3, 0x000c0000
        VCFG    4, 0x0004231b
        li      a0, 33
        li      a1, 0x0
        VALU    0, 17

# CORR
        VCFG    6, 0x00170010
        VCFG    7, 0x0031e122
        VCFG    0, 0x00042ad4
        VCFG    2, 0x00040e69
        VCFG    4, 0x000237b3
        VCFG    5, 0x00040000
        li      a0, 2
        li      a1, 0x0
        VALU    0, 17

# SUB
        VCFG    0, 0x00090e2b
        VCFG    1, 0x00e80d9c
        VCFG    2, 0x00143a34
        VCFG    4, 0x00142605
        li      a0, 2
        li      a1, 0x1
        VALU    3, 2

# ADD
        VCFG    0, 0x000d31f7
        VCFG    1, 0x006001bc
        VCFG    2, 0x0000037b
        VCFG    4, 0x00002b12
        li      a0, 3
        li      a1, 0x0
        VALU    2, 2

# CORR
        VCFG    6, 0x00070004
        VCFG    7, 0x0076d41d
        VCFG    0, 0x000135cc
        VCFG    1, 0x00a00574
        VCFG    2, 0x0005295b
        VCFG    3, 0x02ec06c4
        VCFG    4, 0x000217ff
        VCFG    5, 0x00040000
        li      a0, 7
        li      a1, 0x0
        VALU    0, 17

# SUB
        VCFG    0, 0x00052c0b
        VCFG    1, 0x01a80b9c
        VCFG    2, 0x3ff40ed5
        VCFG    4, 0x00141d66
        li      a0, 33
        li      a1, 0x2
        VALU    3, 2

# CORR
        VCFG    6, 0x00120040
        VCFG    7, 0x0004a371
        VCFG    0, 0x00052b95
        VCFG    1, 0x003c0b8c
        VCFG    4, 0x00151a74
        VCFG    5, 0x00500a38
        li      a0, 16
        li      a1, 0x0
        VALU    0, 3

# ADD
        VCFG    0, 0x00080931
        VCFG    2, 0x00023d27
        VCFG    3, 0x00050000
        VCFG    4, 0x000824e7
        li      a0, 16
        li      a1, 0x2
        VALU    2, 2

# DESCR
        VCFG    7, 0x00f15c68
        VCFG    0, 0x000d394d
        VCFG    1, 0x03cc0768
        VCFG    4, 0x0014171f
        li      a0, 4096
        li      a1, 0x0
        VALU    1, 0

# DESCR
        VCFG    7, 0x00cea098
        VCFG    0, 0x00082052
        VCFG    4, 0x000234c5
        VCFG    5, 0x00090000
        li      a0, 8
        li      a1, 0x0
        VALU    1, 0

# DESCR
        VCFG    7, 0x00fab2b9
        VCFG    0, 0x3ffc011f
        VCFG    4, 0x0008206c
        li      a0, 33
        li      a1, 0x0
        VALU    1, 0

# CORR
        VCFG    6, 0x0013000c
        VCFG    7, 0x00ac0680
        VCFG    0, 0x3ff82854
        VCFG    4, 0x0005331a
        VCFG    5, 0x03700098
        li      a0, 100
        li      a1, 0x0
        VALU    0, 16

# CORR
        VCFG    6, 0x00080048
        VCFG    7, 0x002b3268
        VCFG    0, 0x000211ef
        VCFG    1, 0x000b0000
        VCFG    4, 0x00100ef5
        li      a0, 512
        li      a1, 0x0
        VALU    0, 19

# MAX
        VCFG    0, 0x3ffc3e36
        VCFG    2, 0x000c1e7b
        VCFG    4, 0x0015098c
        VCFG    5, 0x00b0093c
        li      a0, 3
        li      a1, 0x0
        VALU    4, 2

# CORR
        VCFG    6, 0x00110080
        VCFG    7, 0x00931300
        VCFG    0, 0x00041f9a
        VCFG    4, 0x00020ded
        VCFG    5, 0x00020000
        li      a0, 5
        li      a1, 0x0
        VALU    0, 19

# CORR
        VCFG    6, 0x00160008
        VCFG    7, 0x00622028
        VCFG    0, 0x3ff80a1e
        VCFG    4, 0x00023a22
        VCFG    5, 0x00010000
        li      a0, 250
        li      a1, 0x0
        VALU    0, 16

# MAX
        VCFG    0, 0x0005277f
        VCFG    1, 0x03f803ac
        VCFG    2, 0x00053c81
        VCFG    3, 0x00ec0be0
        VCFG    4, 0x0000102b
        li      a0, 2
        li      a1, 0x3
        VALU    4, 2

# CORR
        VCFG    6, 0x00030008
        VCFG    7, 0x007c90e3
        VCFG    0, 0x000424cb
        VCFG    2, 0x00043ef4
        VCFG    4, 0x00000045
        li      a0, 33
        li      a1, 0x0
        VALU    0, 17

# MAX
        VCFG    0, 0x000511d0
        VCFG    1, 0x013000c4
        VCFG    2, 0x001436db
        VCFG    4, 0x00040ddd
        li      a0, 250
        li      a1, 0x2
        VALU    4, 2

# SUB
        VCFG    0, 0x3ff939cf
        VCFG    1, 0x017009a8
        VCFG    2, 0x00040bde
        VCFG    4, 0x001027de
        li      a0, 4
        li      a1, 0x1
        VALU    3, 2

# CORR
        VCFG    6, 0x001c0010
        VCFG    7, 0x0076cd2b
        VCFG    0, 0x000c0e27
        VCFG    4, 0x0002266a
        VCFG    5, 0x00070000
        li      a0, 8
        li      a1, 0x0
        VALU    0, 16

# DESCR
        VCFG    7, 0x00441177
        VCFG    0, 0x000421b2
        VCFG    4, 0x00040d18
        li      a0, 4
        li      a1, 0x0
        VALU    1, 0

# CORR
        VCFG    6, 0x00170080
        VCFG    7, 0x00c41afc
        VCFG    0, 0x00111b0b
        VCFG    1, 0x02380948
        VCFG    4, 0x3ff524c6
        VCFG    5, 0x0270037c
        li      a0, 3
        li      a1, 0x0
        VALU    0, 19

# DESCR
        VCFG    7, 0x00b3d777
        VCFG    0, 0x3ffc3aec
        VCFG    4, 0x000d1327
        VCFG    5, 0x012002e8
        li      a0, 100
        li      a1, 0x0
        VALU    1, 0

# THR
        VCFG    0, 0x00101427
        VCFG    4, 0x001435a0
        li      a0, 5
        li      a1, 0x1bd24
        VALU    6, 0

# CORR
        VCFG    6, 0x00030048
        VCFG    7, 0x0061b737
        VCFG    0, 0x00043bbb
        VCFG    4, 0x00040fcf
        li      a0, 16
        li      a1, 0x0
        VALU    0, 19

# ADD
        VCFG    0, 0x3ffc0cc4
        VCFG    2, 0x00001355
        VCFG    4, 0x00042a59
        li      a0, 8
        li      a1, 0x2
        VALU    2, 2

# MAX
        VCFG    0, 0x3ff91333
        VCFG    1, 0x01280324
        VCFG    2, 0x00020e38
        VCFG    3, 0x00090000
        VCFG    4, 0x00083e1f
        li      a0, 2
        li      a1, 0x0
        VALU    4, 2

# MIN
        VCFG    0, 0x00022613
        VCFG    1, 0x00050000
        VCFG    2, 0x000232b6
        VCFG    3, 0x000a0000
        VCFG    4, 0x3ffc0c3f
        li      a0, 16
        li      a1, 0x3
        VALU    5, 2

# CORR
        VCFG    6, 0x001b0020
        VCFG    7, 0x00f31f07
        VCFG    0, 0x3ff8092e
        VCFG    4, 0x00023e22
        VCFG    5, 0x00020000
        li      a0, 4
        li      a1, 0x0
        VALU    0, 16

# SUB
        VCFG    0, 0x3ff4273b
        VCFG    2, 0x00080c8a
        VCFG    4, 0x000430d9
        li      a0, 16
        li      a1, 0x2
        VALU    3, 2

# CORR
        VCFG    6, 0x00160008
        VCFG    7, 0x00a954bc
        VCFG    0, 0x00081679
        VCFG    2, 0x3ffc2440
        VCFG    4, 0x3ffc0b5b
        li      a0, 33
        li      a1, 0x0
        VALU    0, 1

# CORR
        VCFG    6, 0x001f0004
        VCFG    7, 0x0037506b
        VCFG    0, 0x0005258f
        VCFG    1, 0x03a801e8
        VCFG    2, 0x00083a17
        VCFG    4, 0x000508f4
        VCFG    5, 0x02a007f8
        li      a0, 512
        li      a1, 0x0
        VALU    0, 1

# CORR
        VCFG    6, 0x00120002
        VCFG    7, 0x00436b02
        VCFG    0, 0x0002338e
        VCFG    1, 0x000c0000
        VCFG    4, 0x000d03e5
        VCFG    5, 0x01d002c4
        li      a0, 8
        li      a1, 0x0
        VALU    0, 16

# DESCR
        VCFG    7, 0x009bfee6
        VCFG    0, 0x00011bb8
        VCFG    1, 0x03280990
        VCFG    4, 0x000439a8
        li      a0, 5
        li      a1, 0x0
        VALU    1, 0

# CORR
        VCFG    6, 0x000b0000
        VCFG    7, 0x00e60f84
        VCFG    0, 0x00103719
        VCFG    2, 0x00141f87
        li      a0, 64
        li      a1, 0x0
        VALU    0, 17

# CORR
        VCFG    6, 0x00140002
        VCFG    7, 0x00873003
        VCFG    0, 0x000224dc
        VCFG    1, 0x00080000
        VCFG    2, 0x00101bfe
        VCFG    4, 0x3ff43b1d
        li      a0, 3
        li      a1, 0x0
        VALU    0, 17

# THR
        VCFG    0, 0x3ff81952
        VCFG    4, 0x3ff80b38
        li      a0, 64
        li      a1, 0x12779
        VALU    6, 0

# THR
        VCFG    0, 0x3ff83381
        VCFG    4, 0x00052d89
        VCFG    5, 0x02900b98
        li      a0, 5
        li      a1, 0xc19c
        VALU    6, 0

# CORR
        VCFG    6, 0x00060048
        VCFG    7, 0x009b4439
        VCFG    0, 0x0008154e
        VCFG    4, 0x000433d0
        li      a0, 16
        li      a1, 0x0
        VALU    0, 3

# CORR
        VCFG    6, 0x00110005
        VCFG    7, 0x0046bf50
        VCFG    0, 0x00080858
        VCFG    2, 0x00022be2
        VCFG    3, 0x00080000
        VCFG    4, 0x000c3bd1
        li      a0, 64
        li      a1, 0x0
        VALU    0, 17

# THR
        VCFG    0, 0x00041327
        VCFG    4, 0x000402ab
        li      a0, 5
        li      a1, 0x163fa
        VALU    6, 0

# DESCR
        VCFG    7, 0x00d41833
        VCFG    0, 0x0004115d
        VCFG    4, 0x000c2441
        li      a0, 4096
        li      a1, 0x0
        VALU    1, 0

# CORR
        VCFG    6, 0x00120008
        VCFG    7, 0x0095eca0
        VCFG    0, 0x0004217d
        VCFG    2, 0x0002100c
        VCFG    3, 0x000b0000
        VCFG    4, 0x00053ef5
        VCFG    5, 0x01ac0d90
        li      a0, 250
        li      a1, 0x0
        VALU    0, 17

# DESCR
        VCFG    7, 0x0033e26c
        VCFG    0, 0x0002225c
        VCFG    1, 0x000c0000
        VCFG    4, 0x000c04c8
        li      a0, 100
        li      a1, 0x0
        VALU    1, 0

# MAX
        VCFG    0, 0x0002046b
        VCFG    1, 0x00020000
        VCFG    2, 0x00022c81
        VCFG    3, 0x000b0000
        VCFG    4, 0x00141e2a
        li      a0, 100
        li      a1, 0x2
        VALU    4, 2

# CORR
        VCFG    6, 0x00020000
        VCFG    7, 0x00b9f213
        VCFG    0, 0x3ffd2181
        VCFG    1, 0x00d400b4
        li      a0, 250
        li      a1, 0x0
        VALU    0, 16

# DESCR
        VCFG    7, 0x00a09347
        VCFG    0, 0x00111cce
        VCFG    1, 0x01000ccc
        VCFG    4, 0x00090708
        VCFG    5, 0x00a806a4
        li      a0, 33
        li      a1, 0x0
        VALU    1, 0

# SUB
        VCFG    0, 0x000502c6
        VCFG    1, 0x0340006c
        VCFG    2, 0x00091a1d
        VCFG    3, 0x01d80918
        VCFG    4, 0x3ff52c10
        VCFG    5, 0x01900a98
        li      a0, 4096
        li      a1, 0x1
        VALU    3, 2

# MAX
        VCFG    0, 0x00041917
        VCFG    2, 0x3ff424bc
        VCFG    4, 0x000439df
        li      a0, 3
        li      a1, 0x3
        VALU    4, 2

# SUB
        VCFG    0, 0x001017ec
        VCFG    2, 0x3ff800a6
        VCFG    4, 0x00023026
        VCFG    5, 0x000a0000
        li      a0, 7
        li      a1, 0x0
        VALU    3, 2

# DESCR
        VCFG    7, 0x00acdb8c
        VCFG    0, 0x00110604
        VCFG    1, 0x020404cc
        VCFG    4, 0x000c12d5
        li      a0, 2
        li      a1, 0x0
        VALU    1, 0

# MIN
        VCFG    0, 0x00023471
        VCFG    1, 0x00090000
        VCFG    2, 0x000429a1
        VCFG    4, 0x00140032
        li      a0, 250
        li      a1, 0x1
        VALU    5, 2

# CORR
        VCFG    6, 0x00150080
        VCFG    7, 0x00641209
        VCFG    0, 0x3ffc30ec
        VCFG    4, 0x00111b30
        VCFG    5, 0x03000a28
        li      a0, 3
        li      a1, 0x0
        VALU    0, 19

# Results out
        WAIT_RETIRED 100
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
