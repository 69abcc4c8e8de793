# ============================================================================
# top_mac_bfly4_clear.S  Early fault clears behind a cut BFLY4
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    CLEARS,         16

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_DMA, MBP_OWNER_MAC
        li      s11, 0

# A BFLY4 of 64 butterflies into bank out at offset 256 x case, whose read
# bank (0 for A, 1 for B) is lent to the DMA for two cycles after nops. The
# program then writes CLEAR in every cycle it can, so the clear acts four
# cycles after the last read step, while the butterflies read before the
# fault are still in the pipeline. None of them may be stored.
        .macro  CLEAR_CASE case, lent, out, nops, mods=0
        VMCFG   CFG_A0, DESC0_PAIRED(64 * \case, 0)
        VMCFG   CFG_A1, DESC1_PAIRED(7)
        VMCFG   CFG_B0, DESC0_PAIRED(64 * \case, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(7)
        VMCFG   CFG_S0, DESC0(256 * \case, \out, LINEAR, 1)
        li      a0, 64
        li      a1, BFLY_OPERAND(5, 8 * \case)
        li      t0, MBP_XBAR_OWN_CMD
        li      t1, MBP_OWN_CMD(MBP_OWN_TRANSFER, \lent, MBP_OWNER_MAC, MBP_OWNER_DMA)
        li      t2, MBP_OWN_CMD(MBP_OWN_TRANSFER, \lent, MBP_OWNER_DMA, MBP_OWNER_MAC)
        li      t3, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      t4, MBP_VSEQ_CTRL_CLEAR
        VMAC    MOP_BFLY4, \mods
        .rept   \nops
        nop
        .endr
        sw      t1, 0(t0)
        nop
        sw      t2, 0(t0)
        .rept   CLEARS
        sw      t4, 0(t3)
        .endr
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 10 + \case
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT_REG t1, s11, 20 + \case
        li      t0, MBP_XBAR_WR_COUNT(\out)
        lw      s2, 0(t0)
        .endm

        CLEAR_CASE 0, 0, 2, 20
        CLEAR_CASE 1, 1, 2, 30, MAC_CONJ
        CLEAR_CASE 2, 0, 3, 45
        CLEAR_CASE 3, 1, 3, 60

# A BFLY4 after the clears runs in full
        VMCFG   CFG_A0, DESC0_PAIRED(512, 0)
        VMCFG   CFG_B0, DESC0_PAIRED(512, 1)
        VMCFG   CFG_S0, DESC0(2048, 2, LINEAR, 1)
        li      a1, BFLY_OPERAND(7, 0)
        VMAC    MOP_BFLY4, 0
        WAIT_MAC_RETIRED 1

# Results out
        OWN_BANKS MBP_OWN_TRANSFER, 2, 3, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
