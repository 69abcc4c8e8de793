# ============================================================================
# top_mac_fft4.S  Eight 1024-point radix-4 transforms
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    TRANSFORMS,     8
        .equ    OPS,            TRANSFORMS * 12

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# Transform t works on offsets 512t to 512t+511 of banks 0 to 3 and leaves
# its output in bank 4 + t/4 at offset 1024 (t mod 4)
        .irp    t, 0, 1, 2, 3, 4, 5, 6, 7
        FFT     10, 0, 512 * \t, 4 + \t / 4, 1024 * (\t % 4), 0
        .endr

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
