# ============================================================================
# top_mac_bfly4_hold.S  Faults while an operation waits behind a BFLY4
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 5, MBP_OWNER_DMA, MBP_OWNER_MAC
        li      s1, DESC0_PAIRED(0, 0)
        li      s2, DESC1_PAIRED(5)
        li      s3, DESC0_PAIRED(0, 1)
        li      s5, DESC0(0, 3, LINEAR, 1)
        li      s6, DESC0(0, 5, LINEAR, 1)
        li      s11, 0

# A CMAC of one step queued right behind a BFLY4 of 16 butterflies starts
# two cycles after rule 1 allows it, because rule 5 holds it until its last
# update is not before the BFLY4's retire. The S bank is lent to the DMA for
# two cycles after nops, so that one store of the BFLY4 is refused and the
# fault comes in the cycle rule 1 allows, in each of the two hold cycles, or
# after the CMAC's start. A held CMAC is emptied with the queue and adds
# nothing, a started one keeps the update of its presented step. A CMAC
# with a dump then shows the accumulators in bank 4 at offset out.
        .macro  HOLD_CASE nops, out
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_B0, s6
        li      t0, POST(0, 0)
        VMCFGR  CFG_POST, t0
        li      a0, 4
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR
        addi    s11, s11, 1
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
1:      lw      t1, 0(t0)
        bltu    t1, s11, 1b

        li      s4, DESC0(64 * \out, 2, LINEAR, 1)
        li      a0, 16
        li      a1, BFLY_OPERAND(3, 0)
        li      a2, 4
        li      a3, 0
        li      t0, MBP_XBAR_OWN_CMD
        li      t1, MBP_OWN_CMD(MBP_OWN_TRANSFER, 2, MBP_OWNER_MAC, MBP_OWNER_DMA)
        li      t2, MBP_OWN_CMD(MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_MAC)
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_A1, s2
        VMCFGR  CFG_B0, s3
        VMCFGR  CFG_B1, s2
        VMCFGR  CFG_S0, s4
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_B0, s6
        VMACR   MOP_CMAC, 0
        .rept   \nops
        nop
        .endr
        sw      t1, 0(t0)
        nop
        sw      t2, 0(t0)
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
1:      lw      t1, 0(t0)
        andi    t1, t1, 1
        beqz    t1, 1b
        MAC_CLEAR_REVEAL 4, \out
        .endm

        HOLD_CASE 11, 0
        HOLD_CASE 12, 1
        HOLD_CASE 13, 2
        HOLD_CASE 14, 3
        HOLD_CASE 15, 4

# A CMAC with a configuration error (a dump period above 4096) right behind
# a BFLY4 starts when rule 1 allows and is not held by rule 5. Its fault is
# taken as an interrupt in a run of nops, which places it to the cycle, and
# it cuts the BFLY4 before its last stores.
        la      t0, handler
        csrw    mtvec, t0
        li      t0, 0x20000
        csrs    mie, t0
        csrsi   mstatus, 8
        li      s4, DESC0(448, 2, LINEAR, 1)
        li      s7, DESC0(32, 4, LINEAR, 1)
        li      s8, POST(4097, 0)
        li      a0, 16
        li      a1, BFLY_OPERAND(3, 0)
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_B0, s3
        VMCFGR  CFG_S0, s4
        la      s9, error_done
error_op:
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_B0, s6
        VMCFGR  CFG_S0, s7
        VMCFGR  CFG_POST, s8
        VMACR   MOP_CMAC, 0
        .rept   40
        nop
        .endr
        li      a0, 5
        j       mbp_exit
error_done:
        csrci   mstatus, 8
        li      t0, 0x80000011
        EXPECT_REG s10, t0, 6
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT_REG t1, s11, 7

# Results out
        OWN_BANKS MBP_OWN_TRANSFER, 2, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret

# Record the cause and the fault PC, clear the fault and resume at s9
handler:
        csrr    s10, mcause
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        li      t0, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      t2, MBP_VSEQ_CTRL_CLEAR
        sw      t2, 0(t0)
        csrw    mepc, s9
        mret
