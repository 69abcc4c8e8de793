# ============================================================================
# top_xbar_take_mac.S  Bank handed from a reading ALU to a MAC COPY
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    TAKE_BANK,      3
        .equ    ALU_STORE_BANK, 0
        .equ    MAC_STORE_BANK, 4
        .equ    THR_LENGTH,     1024
        .equ    COPY_LENGTH,    256
        .equ    LEAD,           16

# A THR of the ALU cluster reads bank 3 when the bank goes to the MAC
# cluster, and a MAC COPY of bank 3 is pushed right behind the TRANSFER.
# The THR's refused reads up to its fault and the COPY's first reads enter
# bank 3 in the same cycles.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, TAKE_BANK, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, TAKE_BANK, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, ALU_STORE_BANK, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, MAC_STORE_BANK, 0, MBP_OWNER_MAC

# THR at threshold 0 copies bank 3 into bank 0
        VCFG    CFG_A0, DESC0(0, TAKE_BANK, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, ALU_STORE_BANK, LINEAR, 1)
        li      a0, THR_LENGTH
        li      a1, 0
thr_operation:
        VALU    OP_THR, LM_ONE

# COPY of bank 3 into bank 4, pushed right behind the TRANSFER
        VMCFG   0, DESC0(0, TAKE_BANK, LINEAR, 1)
        VMCFG   4, DESC0(0, MAC_STORE_BANK, LINEAR, 1)
        li      a0, COPY_LENGTH
        li      a1, 0
        li      t0, MBP_XBAR_OWN_CMD
        li      t1, MBP_OWN_CMD(MBP_OWN_TRANSFER, TAKE_BANK, MBP_OWNER_ALU, MBP_OWNER_MAC)
        .rept   LEAD
        nop
        .endr
        sw      t1, 0(t0)
        VMAC    MOP_COPY, 0

# The THR faults on its refused read, the COPY runs through
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
.Lfault_poll:
        lw      t1, 0(t0)
        andi    t1, t1, MBP_VSEQ_STATUS_FAULT
        beqz    t1, .Lfault_poll
        GETREG  a3, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        GETREG  a3, MBP_VSEQ_FAULT_PC(MBP_VALU_BASE)
        la      a4, thr_operation
        EXPECT_REG a3, a4, 3
        li      t0, MBP_VSEQ_CTRL(MBP_VALU_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)

# The COPY retires without a fault
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        li      t2, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
.Lcopy_poll:
        lw      a3, 0(t2)
        andi    a3, a3, MBP_VSEQ_STATUS_FAULT
        EXPECT  a3, 0, 4
        lw      t1, 0(t0)
        beqz    t1, .Lcopy_poll
        GETREG  a3, MBP_VSEQ_RETIRED(MBP_VALU_BASE)

# Copies out through the DMA
        OWN     MBP_OWN_TRANSFER, ALU_STORE_BANK, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, MAC_STORE_BANK, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        j       mbp_exit
