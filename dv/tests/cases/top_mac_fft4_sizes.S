# ============================================================================
# top_mac_fft4_sizes.S  Radix-4 and mixed-radix transforms and their inverses
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            120

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# A 2^m-point transform takes its halves from banks 0 and 1 at offset N/2
# and leaves its output in bank 4 at offset N. Its output halves then go back to banks 0 and 1, and the inverse
# with CONJ leaves its output in bank 5 at offset N. A round trip of K
# stages is 4K + 6 operations, 120 for the six sizes.
        .macro  ROUND_TRIP m
        .set    half, 1 << (\m - 1)
        FFT     \m, 0, half, 4, 2 * half, 0
        VMCFG   CFG_A0, DESC0(2 * half, 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(half, 0, LINEAR, 1)
        li      a0, 1 << (\m - 1)
        VMAC    MOP_COPY, 0
        VMCFG   CFG_A0, DESC0(2 * half + (1 << (\m - 1)), 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(half, 1, LINEAR, 1)
        VMAC    MOP_COPY, 0
        FFT     \m, 0, half, 5, 2 * half, MAC_CONJ
        .endm

        ROUND_TRIP 4
        ROUND_TRIP 5
        ROUND_TRIP 6
        ROUND_TRIP 7
        ROUND_TRIP 8
        ROUND_TRIP 9

# Results out
        WAIT_MAC_RETIRED OPS
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 3
        OWN_BANKS MBP_OWN_TRANSFER, 4, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 4
        li      a0, 1
        mv      ra, s0
        ret
