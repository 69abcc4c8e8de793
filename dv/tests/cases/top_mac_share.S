# ============================================================================
# top_mac_share.S  Both clusters at once, and a bank handed from ALU to MAC
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    HANDOVER_NOPS,  41
        .equ    THR_LENGTH,     176

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN_BANKS MBP_OWN_TRANSFER, 3, 5, MBP_OWNER_DMA, MBP_OWNER_MAC
        OWN_BANKS MBP_OWN_TRANSFER, 6, 7, MBP_OWNER_DMA, MBP_OWNER_ALU

# ADD on the ALU and CMUL on the MAC cluster over 4096 samples each, at once
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_B0, DESC0(0, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_A0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        li      a0, 4096
        li      a1, 1
        VALU    OP_ADD, LM_OPND
        li      a1, 0
        VMAC    MOP_CMUL, MAC_CONJ
        li      t0, MBP_XBAR_RD_COUNT(0)
        lw      t1, 0(t0)
        lw      t2, 24(t0)
        WAIT_RETIRED 1
        WAIT_MAC_RETIRED 1

# Bank 6 goes from the ALU to the MAC cluster while the THR's last reads
# drain. The COPY waits on the CMUL before it, so it starts exactly in the
# transfer's memory stage and its first step enters bank 6 two cycles later.
        VCFG    CFG_A0, DESC0(0, 6, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 7, LINEAR, 1)
        VMCFG   CFG_A0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 4, LINEAR, 3)
        VMCFG   CFG_S0, DESC0(2048, 5, LINEAR, 1)
        li      a0, 200
        li      a1, 0
        li      t0, MBP_XBAR_OWN_CMD
        li      t1, MBP_OWN_CMD(MBP_OWN_TRANSFER, 6, MBP_OWNER_ALU, MBP_OWNER_MAC)
        li      a2, THR_LENGTH
        li      a3, 100
        VMAC    MOP_CMUL, 0
        VMCFG   CFG_A0, DESC0(0, 6, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        mv      a0, a2
        mv      a1, a3
        VALU    OP_THR, LM_ONE
        li      a0, 512
        VMAC    MOP_COPY, 0
        .rept   HANDOVER_NOPS
        nop
        .endr
handover:
        sw      t1, 0(t0)
        WAIT_RETIRED 2
        WAIT_MAC_RETIRED 3

# Results out
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 4
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 5
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      t0, MBP_XBAR_RD_COUNT(6)
        lw      t1, 0(t0)
        li      a0, 1
        mv      ra, s0
        ret
