# ============================================================================
# top_irq_wfi.S  WFI woken by interrupts with mstatus.MIE clear
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    MIE_MEIE,       0x800
        .equ    MIE_ALU_FAULT,  0x10000
        .equ    HANDOVER,       0x77
        .equ    FAULT_LENGTH,   4
        .equ    GAP,            8

# Register use: s3 traps taken, s4 waits ended without a trap, s5 mepc seen
# by the handler

# Clear one source in EVT_IRQ_STATUS and wait until the line is low again
        .macro  CLEAR_STATUS source
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, \source
        sw      t1, 0(t0)
        call    pause
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s3, 0
        li      s4, 0
        li      s5, 0
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_C2H_BELL | MBP_IRQ_H2C_BELL
        li      t0, MIE_MEIE
        csrw    mie, t0

# Own doorbell, pending when the WFI enters execute
        li      t0, MBP_MBX_C2H_BELL
        li      t1, 1
        sw      t1, 0(t0)
        call    pause
        csrr    a1, mip
        wfi
        addi    s4, s4, 1
        li      t2, MIE_MEIE
        EXPECT_REG a1, t2, 2
        CLEAR_STATUS MBP_IRQ_C2H_BELL

# Doorbell rung just before the WFI, seen in the first cycle of the wait
        li      t0, MBP_MBX_C2H_BELL
        li      t1, 1
        sw      t1, 0(t0)
        wfi
        addi    s4, s4, 1
        CLEAR_STATUS MBP_IRQ_C2H_BELL

# Host doorbell, written while the controller waits
        SETREG  MBP_MBX_C2H_MSG(1), HANDOVER
        wfi
        addi    s4, s4, 1
        CLEAR_STATUS MBP_IRQ_H2C_BELL

# ALU cluster fault, 5 cycles after the refused THR's execute cycle
        li      t0, MIE_ALU_FAULT
        csrw    mie, t0
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 0, LINEAR, 1)
        li      a0, FAULT_LENGTH
        li      a1, 0
        VALU    OP_THR, LM_ONE
        wfi
        addi    s4, s4, 1
        li      t0, MBP_VSEQ_CTRL(MBP_VALU_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
1:      lw      t1, 0(t0)
        andi    t1, t1, MBP_VSEQ_STATUS_FAULT
        bnez    t1, 1b
        mv      a0, s3
        EXPECT  a0, 0, 3
        mv      a0, s4
        EXPECT  a0, 4, 4

# With mstatus.MIE set the same wake is a trap
        li      t0, MIE_MEIE
        csrw    mie, t0
        csrsi   mstatus, 8
        li      t0, MBP_MBX_C2H_BELL
        li      t1, 1
        sw      t1, 0(t0)
        wfi
after_wfi:
        la      t2, after_wfi
        EXPECT_REG s5, t2, 5
        mv      a0, s3
        EXPECT  a0, 1, 6
        mv      a0, s4
        EXPECT  a0, 4, 7
        li      a0, 1
        j       mbp_exit

pause:
        li      t1, GAP
1:      addi    t1, t1, -1
        bnez    t1, 1b
        ret

        .balign 4
handler:
        csrr    s5, mepc
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_C2H_BELL
        sw      t1, 0(t0)
        addi    s3, s3, 1
        mret
