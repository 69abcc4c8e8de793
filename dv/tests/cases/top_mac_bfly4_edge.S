# ============================================================================
# top_mac_bfly4_edge.S  Paired streams at the bank end and smallest J
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_DMA, MBP_OWNER_MAC

# BFLY4 of length butterflies from A in bank 0 and B in bank 1, both with
# pair distance 2^log2_j, into bank out at offset s_offset with the stride
        .macro  EDGE a_offset, b_offset, log2_j, out, s_offset, stride, length, stage, first, mods=0
        VMCFG   CFG_A0, DESC0_PAIRED(\a_offset, 0)
        VMCFG   CFG_A1, DESC1_PAIRED(\log2_j)
        VMCFG   CFG_B0, DESC0_PAIRED(\b_offset, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(\log2_j)
        VMCFG   CFG_S0, DESC0(\s_offset, \out, LINEAR, \stride)
        li      a0, \length
        li      a1, BFLY_OPERAND(\stage, \first)
        VMAC    MOP_BFLY4, \mods
        .endm

# Runs that end at offset 4095, and runs that wrap to 0, with J = 4
        EDGE    4088, 4088, 2, 2, 0, 1, 4, 3, 5
        EDGE    4092, 4093, 2, 2, 16, 1, 4, 8, 200, MAC_CONJ
        EDGE    4094, 4095, 2, 2, 32, 1, 2, 1, 1

# The largest J, 2048, from the middle of the bank and across its end
        EDGE    2040, 4094, 11, 2, 64, 1, 8, 6, 17

# The smallest J at odd offsets and the shortest BFLY4, storing across the
# end of the S bank, then with a negative and a stride of 3
        EDGE    7, 1, 2, 3, 4092, 1, 2, 0, 0
        EDGE    13, 2, 2, 3, 100, -1, 2, 2, 3, MAC_CONJ
        EDGE    21, 30, 2, 3, 3100, 3, 6, 4, 9

# 512 butterflies with J = 1024, which take every twiddle of stage 8, B
# wrapping across the bank end
        EDGE    0, 3000, 10, 2, 128, 1, 512, 8, 300, MAC_CONJ
        EDGE    1, 2, 10, 3, 1024, 1, 512, 7, 0

# Results out
        WAIT_MAC_RETIRED 9
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 3
        OWN_BANKS MBP_OWN_TRANSFER, 2, 3, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 4
        li      a0, 1
        mv      ra, s0
        ret
