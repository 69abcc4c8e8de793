# ============================================================================
# ctl_irq.S  Interrupt timing, gating, priority and WFI wake-up
# ============================================================================

#include "ctl_macros.inc"

# The handler reads mcycle into tp first, records mcause in s3 and mepc in
# s4, counts in s6, logs each cause at s11 and clears the source. When s9 is
# nonzero it also schedules the next external interrupt s9 cycles later.
        .macro  EXPECT_IRQ label, cause, count, code
        EXPECT  s6, \count, \code
        EXPECT  s3, \cause, \code
        la      t4, \label
        EXPECT_EQ s4, t4, \code
        .endm

        .equ    CAUSE_EXT, 0x8000000B
        .equ    CAUSE_ALU, 0x80000010
        .equ    CAUSE_MAC, 0x80000011

        .text
        .globl  main
main:
        li      a5, TB_BASE
        la      a1, trap_entry
        csrw    mtvec, a1
        li      s6, 0
        li      s9, 0
        li      s11, DTCM_BASE + 0x400
        li      a1, 0x30800
        csrw    mie, a1
        csrsi   mstatus, 8

# ============================================================================
# External interrupt on a stream of instructions
# ============================================================================
        csrr    t0, mcycle
        TB_WRITE TB_IRQ_EXT_AT, 12
        .rept   12
        nop
        .endr
irq_1:  .rept   8
        nop
        .endr
        EXPECT_IRQ irq_1, CAUSE_EXT, 1, 1
        sub     t1, tp, t0
        EXPECT  t1, 19, 2

# ============================================================================
# Gating by MIE and by the guard input
# ============================================================================
        csrci   mstatus, 8
        TB_WRITE TB_IRQ_EXT, 1
        .rept   10
        nop
        .endr
        EXPECT  s6, 1, 10
        csrsi   mstatus, 8
irq_2:  nop
        EXPECT_IRQ irq_2, CAUSE_EXT, 2, 11

        TB_WRITE TB_IRQ_ALLOW, 0
        TB_WRITE TB_IRQ_EXT, 1
        .rept   10
        nop
        .endr
        EXPECT  s6, 2, 12
        TB_WRITE TB_IRQ_ALLOW, 1
        nop
irq_3:  nop
        EXPECT_IRQ irq_3, CAUSE_EXT, 3, 13

        # Disabled in mie
        csrw    mie, x0
        TB_WRITE TB_IRQ_EXT, 1
        nop
        nop
        csrr    a1, mip
        EXPECT  a1, 0x800, 14
        EXPECT  s6, 3, 15
        li      a1, 0x30800
        csrw    mie, a1
irq_4:  nop
        EXPECT_IRQ irq_4, CAUSE_EXT, 4, 16

# ============================================================================
# A divide completes first, a bubble passes the interrupt on
# ============================================================================
        li      a2, 100
        li      a3, 7
        csrr    t0, mcycle
        TB_WRITE TB_IRQ_EXT_AT, 5
        div     a1, a2, a3
irq_5:  nop
        EXPECT_IRQ irq_5, CAUSE_EXT, 5, 20
        EXPECT  a1, 14, 21
        sub     t1, tp, t0
        EXPECT  t1, 41, 22

        csrr    t0, mcycle
        TB_WRITE TB_IRQ_EXT_AT, 2
        j       irq_6
        nop
irq_6:  nop
        EXPECT_IRQ irq_6, CAUSE_EXT, 6, 23
        sub     t1, tp, t0
        EXPECT  t1, 10, 24

        # The load-use bubble: the dependent instruction takes it
        li      s0, DTCM_BASE
        csrr    t0, mcycle
        TB_WRITE TB_IRQ_EXT_AT, 2
        nop
        lw      a1, 0(s0)
irq_7:  addi    a1, a1, 1
        EXPECT_IRQ irq_7, CAUSE_EXT, 7, 25
        sub     t1, tp, t0
        EXPECT  t1, 10, 26

# ============================================================================
# Priority: ALU fault, MAC fault, external
# ============================================================================
        csrci   mstatus, 8
        TB_WRITE TB_IRQ_EXT, 1
        TB_WRITE TB_MAC_FAULT, 2
        TB_WRITE TB_ALU_FAULT, 2
        nop
        nop
        csrr    a1, mip
        EXPECT  a1, 0x30800, 30
        csrsi   mstatus, 8
irq_8:  nop
        EXPECT_IRQ irq_8, CAUSE_EXT, 10, 31
        lw      a1, -20(s11)
        EXPECT  a1, CAUSE_ALU, 32
        lw      a1, -12(s11)
        EXPECT  a1, CAUSE_MAC, 33
        lw      a1, -4(s11)
        EXPECT  a1, CAUSE_EXT, 34

# ============================================================================
# WFI: an interrupt in the wait, and one due while WFI is in EX
# ============================================================================
        csrr    t0, mcycle
        TB_WRITE TB_IRQ_EXT_AT, 10
        wfi
irq_9:  nop
        EXPECT_IRQ irq_9, CAUSE_EXT, 11, 40
        sub     t1, tp, t0
        EXPECT  t1, 17, 41

        csrci   mstatus, 8
        TB_WRITE TB_IRQ_EXT, 1
        li      s9, 20
        csrsi   mstatus, 8
irq_10: wfi
irq_11: nop
        EXPECT  s6, 13, 42
        lw      a1, -12(s11)
        EXPECT  a1, CAUSE_EXT, 43
        EXPECT  s3, CAUSE_EXT, 44
        la      t4, irq_11
        EXPECT_EQ s4, t4, 45
        lw      a1, -16(s11)
        la      t4, irq_10
        EXPECT_EQ a1, t4, 46

        li      a0, 1
        ret

# ============================================================================
# Interrupt handler
# ============================================================================
        .balign 4
trap_entry:
        csrr    tp, mcycle
        csrr    s3, mcause
        csrr    s4, mepc
        addi    s6, s6, 1
        sw      s4, 0(s11)
        sw      s3, 4(s11)
        addi    s11, s11, 8
        li      t4, CAUSE_ALU
        bne     s3, t4, 1f
        sw      zero, TB_ALU_FAULT(a5)
        mret
1:      li      t4, CAUSE_MAC
        bne     s3, t4, 2f
        sw      zero, TB_MAC_FAULT(a5)
        mret
2:      li      t4, CAUSE_EXT
        bne     s3, t4, 3f
        sw      zero, TB_IRQ_EXT(a5)
        beqz    s9, 4f
        sw      s9, TB_IRQ_EXT_AT(a5)
        li      s9, 0
4:      mret
3:      li      a0, 98
        j       mbp_exit
