# ============================================================================
# top_mac_paired_cont.S  Refused first steps continue a paired stream
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    LEND_NOPS,      6

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 4, 7, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 4, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# BFLY4 of two butterflies whose A stream leaves a paired stream of J = 8
# on bank 4 after four elements, at offset, from banks 4 and 6 into bank 7
        .macro  LEAVE_PAIRED offset
        VMCFG   CFG_A0, DESC0_PAIRED(\offset, 4)
        VMCFG   CFG_A1, DESC1_PAIRED(3)
        VMCFG   CFG_B0, DESC0_PAIRED(\offset, 6)
        VMCFG   CFG_B1, DESC1_PAIRED(3)
        VMCFG   CFG_S0, DESC0(\offset, 7, LINEAR, 1)
        li      a0, 2
        li      a1, BFLY_OPERAND(1, 0)
        VMAC    MOP_BFLY4, 0
        .endm

# In round 1 a COPY stores two elements a step (stride 2) into bank 4, and
# its first store is refused, so its later stores continue the paired
# stream at element 4 and are accepted
        LEAVE_PAIRED 1000
        WAIT_MAC_RETIRED 1
        VMCFG   CFG_A0, DESC0(0, 5, LINEAR, 2)
        VMCFG   CFG_S0, DESC0(2000, 4, LINEAR, 2)
        li      a0, 64
        li      a1, 0
        call    lend_bank
        li      t0, MBP_XBAR_WR_COUNT(4)
        lw      s2, 0(t0)

# In round 2 the stores carry four elements (stride 1), which cannot enter
# a paired stream and are refused
        LEAVE_PAIRED 1100
        WAIT_MAC_RETIRED 2
        VMCFG   CFG_A0, DESC0(0, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2400, 4, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        call    lend_bank
        li      t0, MBP_XBAR_WR_COUNT(4)
        lw      s2, 0(t0)

# In round 3 a COPY reads one element a step (stride 4) from bank 4, and
# its first read is refused, so its later reads continue the paired stream
        LEAVE_PAIRED 1200
        WAIT_MAC_RETIRED 3
        VMCFG   CFG_A0, DESC0(500, 4, LINEAR, 4)
        VMCFG   CFG_S0, DESC0(3200, 5, LINEAR, 1)
        li      a0, 32
        call    lend_read_bank
        li      t0, MBP_XBAR_RD_COUNT(4)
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

        MAC_LEND_ROUTINES 4, 4, LEND_NOPS
