# ============================================================================
# top_irq_trap_mac.S  MAC fault interrupt across traps and the ALU fault
# ============================================================================

#include "top_irq_trap.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    MIE_MAC_FAULT,  0x20000
        .equ    FAULT_LENGTH,   4
        .equ    COPY_LENGTH,    256
        .equ    MAC_HOLD,       164
        .equ    ALU_HOLD,       136
        .equ    MCAUSE_ALU,     0x80000010
        .equ    MCAUSE_MAC,     0x80000011
        .equ    MCAUSE_EXT,     0x8000000B

# ============================================================================
# Sweeps
# ============================================================================

# A COPY from bank 3, which the MAC cluster does not own, is refused at its
# first read. Gap g puts the instruction under test in execute 1 + g cycles
# after the COPY, and the interrupt arrives 4 - g cycles from it.
        .macro  READ_SWEEP kind, traps
        .irp    gap, 0, 1, 2, 3, 4, 5, 6, 7, 8
        ARRIVAL copy, irq_trap_mac, \kind, \gap, \traps, tail=4
        .endr
        .endm

# A COPY from bank 4 into bank 5 is refused at its first store, later than
# a refused read. Gap g puts the instruction under test in execute g - 19
# cycles after the COPY, and the interrupt arrives 32 - g cycles from it.
        .macro  STORE_SWEEP kind, traps
        .irp    gap, 24, 25, 26, 27
        ARRIVAL copy, irq_trap_mac, \kind, \gap, \traps, lead=20, tail=4
        .endr
        .endm

# ============================================================================
# Priority
# ============================================================================

# A stale arm and a THR refused at its first read make the external and the
# ALU fault interrupt pending early in the divide. A COPY of MAC_HOLD
# samples from bank 4 holds back a COPY from bank 3, so that the MAC fault
# arrives 42 - g cycles after the divide enters execute, before the divide's
# end or in the first cycles of the ALU fault handler. The MAC fault must be
# taken after the ALU fault and before the external interrupt. The
# descriptors of banks 4 and 3 are in t0 and t1, the length in t2.
        .macro  MAC_LATE gap
        HOLD_BACK copy, t0, t1
        FILL    \gap
        sw      s10, 0(s9)
        VALU    OP_THR, LM_ONE
irq_trap_mac_alu_pending_\gap:
        UNDER_divide
        FILL    AFTER
        ORDER   MCAUSE_ALU, MCAUSE_MAC, MCAUSE_EXT
        .set    INTERRUPTS, INTERRUPTS + 3
        .endm

# The reverse: a COPY from bank 3 makes the MAC fault pending early in the
# divide, and a THR of ALU_HOLD samples on bank 1 holds back a THR on bank
# 0, so that the ALU fault arrives 36 - g cycles after the divide enters
# execute, up to the cycle after its end. The ALU fault must still be taken
# first. The ALU descriptors of banks 1 and 0 are in a5 and s1, and s1 is
# given back afterwards.
        .macro  ALU_LATE gap
        HOLD_BACK thr, a5, s1
        FILL    \gap
        VMAC    MOP_COPY, 0
irq_trap_alu_mac_pending_\gap:
        UNDER_divide
        FILL    AFTER
        ORDER   MCAUSE_ALU, MCAUSE_MAC
        .set    INTERRUPTS, INTERRUPTS + 2
        .endm

# The last log entries hold the given causes, oldest first
        .macro  ORDER first, second, third
        .ifnb   \third
        lw      a3, -36(s0)
        EXPECT  a3, \first, 6
        lw      a3, -24(s0)
        EXPECT  a3, \second, 7
        lw      a3, -12(s0)
        EXPECT  a3, \third, 8
        .else
        lw      a3, -24(s0)
        EXPECT  a3, \first, 9
        lw      a3, -12(s0)
        EXPECT  a3, \second, 10
        .endif
        .endm

# ============================================================================
# Program
# ============================================================================

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0

# One COPY on loaded samples, so that the retire log is compared as well
        LOAD_BANKS 6, MBP_OWNER_MAC
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VMAC    MOP_COPY, 0
        WAIT_MAC_RETIRED 1

# THRs for the priority cases, on bank 0 or behind a hold on bank 1
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_ALU
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)

        UNDER_SETUP
        STALE_SETUP
        ENABLE_INTERRUPTS MBP_IRQ_TRIG_STALE, MIE_ALU_FAULT | MIE_MAC_FAULT | MIE_MEIE

# Refused reads
        li      a0, FAULT_LENGTH
        VMCFG   CFG_A0, DESC0(0, 3, LINEAR, 1)
        ALL_KINDS READ_SWEEP
        CHECK_LOG
        RESTART_LOG

# Refused stores, for the later arrivals
        li      a0, COPY_LENGTH
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        ALL_KINDS STORE_SWEEP
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        CHECK_LOG
        RESTART_LOG

# MAC fault late against a pending ALU fault and external interrupt
        li      t0, DESC0(0, 4, LINEAR, 1)
        li      t1, DESC0(0, 3, LINEAR, 1)
        li      t2, MAC_HOLD
        .irp    gap, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14
        MAC_LATE \gap
        .endr
        CHECK_LOG
        RESTART_LOG

# ALU fault late against a pending MAC fault
        li      a5, DESC0(0, 1, LINEAR, 1)
        li      s1, DESC0(0, 0, LINEAR, 1)
        li      t2, ALU_HOLD
        .irp    gap, 2, 3, 4, 5, 6, 7, 8, 9
        ALU_LATE \gap
        .endr
        la      s1, scratch
        CHECK_LOG

        FINAL_CHECKS
        li      a0, 1
        j       mbp_exit

# ============================================================================
# Trap handler
# ============================================================================

# Exceptions step over the trapping instruction. The external interrupt
# clears TRIG_STALE, and each fault interrupt clears its own fault.
        .balign 4
handler:
        HANDLER_ENTRY
        andi    t4, t3, 0x1f
        li      t5, 0x10
        beq     t4, t5, 2f
        li      t5, 0x11
        beq     t4, t5, 3f
        li      t4, MBP_IRQ_TRIG_STALE
        sw      t4, 0(s11)
        mret
2:      CLEAR_FAULT MBP_VALU_BASE
        mret
3:      CLEAR_FAULT MBP_VMAC_BASE
        mret

        .bss
        .balign 4
scratch:
        .space  4
trap_log:
        .space  12 * 400
