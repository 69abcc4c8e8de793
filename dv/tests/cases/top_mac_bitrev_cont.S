# ============================================================================
# top_mac_bitrev_cont.S  Refused first steps continue a bit-reversed stream
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    LEND_NOPS,      6

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 4, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 4, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# In round 1 a bit-reversed store stream of span 4 is left on bank 4 after
# five elements. The next COPY stores one element a step (stride 4), and its
# first store is refused, so its later stores continue the bit-reversed
# stream at element 5 and are accepted.
        VMCFG   CFG_A0, DESC0(0, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1000, 4, BITREV, 0)
        VMCFG   CFG_S1, DESC1_BITREV(4)
        li      a0, 5
        li      a1, 0
        VMAC    MOP_COPY, 0
        WAIT_MAC_RETIRED 1
        VMCFG   CFG_A0, DESC0(100, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2000, 4, LINEAR, 4)
        li      a0, 64
        call    lend_bank
        li      t0, MBP_XBAR_WR_COUNT(4)
        lw      s2, 0(t0)

# In round 2 such a stream is continued by steps of four elements (stride
# 1), which cannot enter a bit-reversed stream and are refused
        VMCFG   CFG_A0, DESC0(200, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1032, 4, BITREV, 0)
        VMCFG   CFG_S1, DESC1_BITREV(3)
        li      a0, 3
        VMAC    MOP_COPY, 0
        WAIT_MAC_RETIRED 2
        VMCFG   CFG_A0, DESC0(300, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2400, 4, LINEAR, 1)
        li      a0, 64
        call    lend_bank
        li      t0, MBP_XBAR_WR_COUNT(4)
        lw      s2, 0(t0)

# In round 3 a bit-reversed read stream of span 5 left on bank 5 by a COPY
# is continued by the reads of a COPY at one element a step whose first read
# is refused
        VMCFG   CFG_A0, DESC0(64, 5, BITREV, 0)
        VMCFG   CFG_A1, DESC1_BITREV(5)
        VMCFG   CFG_S0, DESC0(3000, 4, LINEAR, 4)
        li      a0, 11
        VMAC    MOP_COPY, 0
        WAIT_MAC_RETIRED 3
        VMCFG   CFG_A0, DESC0(500, 5, LINEAR, 4)
        VMCFG   CFG_S0, DESC0(3200, 4, LINEAR, 1)
        li      a0, 32
        call    lend_read_bank
        li      t0, MBP_XBAR_RD_COUNT(5)
        lw      s2, 0(t0)

# Results out
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret

# ============================================================================
# Bank lending
# ============================================================================

        MAC_LEND_ROUTINES 4, 5, LEND_NOPS
