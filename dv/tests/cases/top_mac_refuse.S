# ============================================================================
# top_mac_refuse.S  Steps after a refused first store continue another stream
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    LEND_NOPS,      6
        .equ    COPY_STRIDE,    1

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 4, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 4, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# A stride-4 stream left open on bank 4 at offset 1000 + 4 x 16
        VMCFG   CFG_A0, DESC0(0, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1000, 4, LINEAR, 4)
        li      a0, 16
        li      a1, 0
        VMAC    MOP_COPY, 0
        WAIT_MAC_RETIRED 1

# Bank 4 is lent to the DMA for exactly the cycle in which the next COPY's
# first store enters it. Its next two stores are presented before the
# fault cycle and continue the stride-4 stream.
        li      t0, MBP_XBAR_OWN_CMD
        li      t1, MBP_OWN_CMD(MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA)
        li      t2, MBP_OWN_CMD(MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC)
        VMCFG   CFG_A0, DESC0(100, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2000, 4, LINEAR, COPY_STRIDE)
        li      a0, 64
refused_op:
        VMAC    MOP_COPY, 0
        .rept   LEND_NOPS
        nop
        .endr
lend:
        sw      t1, 0(t0)
        nop
        sw      t2, 0(t0)
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
1:      lw      t1, 0(t0)
        andi    t1, t1, 1
        beqz    t1, 1b
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        li      t0, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        li      t0, MBP_XBAR_WR_COUNT(4)
        lw      t1, 0(t0)

# Results out
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
