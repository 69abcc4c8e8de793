# ============================================================================
# top_mac_core_reset.S  Core reset with a full result FIFO and live accumulators
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    SECOND_RUN,     2
        .equ    RESET_SIGNAL,   0x55

        .text
        .globl  main
main:
        li      t0, MBP_MBX_H2C_MSG(0)
        lw      t1, 0(t0)
        li      t2, SECOND_RUN
        beq     t1, t2, second_run

# First run: nine searches overflow the FIFO, a saturating CMAC leaves the
# accumulators full and its flags set, and a long CMAC is in flight
        OWN_BANKS MBP_OWN_CLAIM, 4, 6, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 4, 6, MBP_OWNER_DMA, MBP_OWNER_MAC
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 5, LINEAR, 1)
        li      a0, 16
        li      a1, 0
        .rept   9
        VMAC    MOP_SEARCH, 0
        .endr
        li      a0, 4096
        VMAC    MOP_CMAC, MAC_CLR
        VMAC    MOP_CMAC, 0
        VMAC    MOP_CMAC, 0
        WAIT_MAC_RETIRED 12
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)
        EXPECT  t1, 0x108, 3
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 4)
        VMAC    MOP_CMAC, 0

# The host resets the core once it sees the signal
        li      t0, MBP_MBX_C2H_MSG(2)
        li      t1, RESET_SIGNAL
        sw      t1, 0(t0)
1:      j       1b

# Second run: FIFO, flags and accumulators are clear, the MAC banks are free
second_run:
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 4
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 5
        li      t0, MBP_VSEQ_ACC_OVF(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 6
        li      t0, MBP_VMAC_RES_STATUS
        lw      t1, 0(t0)
        EXPECT  t1, 0, 7
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        EXPECT  t1, 0, 8
        lw      t1, 4(t0)
        EXPECT  t1, 0, 9
        li      t0, MBP_XBAR_OWN_TABLE
        lw      t1, 0(t0)
        EXPECT  t1, 0x00000000, 10

# A CMAC without CLR adds to zero
        OWN_BANKS MBP_OWN_CLAIM, 4, 6, 0, MBP_OWNER_MAC
        VMCFG   CFG_POST, POST(16, 20)
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 5, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VMAC    MOP_CMAC, 0
        WAIT_MAC_RETIRED 1
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 11
        li      a0, 1
        j       mbp_exit
