# ============================================================================
# top_irq_trap_alu.S  ALU fault interrupt across traps, and dropped pushes
# ============================================================================

#include "top_irq_trap.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    FAULT_LENGTH,   4
        .equ    HOLD_LENGTH,    136
        .equ    COPY_LENGTH,    256

# ============================================================================
# Sweeps
# ============================================================================

# A THR on bank 0, which the ALU cluster does not own, is refused at its
# first read. The cluster is faulted from 5 cycles after the THR's execute
# cycle, so gap g makes the interrupt arrive 4 - g cycles from the execute
# cycle of the instruction under test.
        .macro  FAULT_SWEEP kind, traps
        .irp    gap, 0, 1, 2, 3, 4, 5, 6, 7, 8
        ARRIVAL thr, irq_trap_alu, \kind, \gap, \traps
        .endr
        .endm

# A THR from bank 1 into bank 0 is refused at its first store, so the fault
# comes later than a refused read can make it. Gap g puts the instruction
# under test in execute g - 19 cycles after the THR, and the interrupt arrives
# 30 - g cycles from it.
        .macro  STORE_FAULT_SWEEP kind, traps
        .irp    gap, 22, 23, 24, 25
        ARRIVAL thr, irq_trap_alu, \kind, \gap, \traps, lead=20, tail=4
        .endr
        .endm

# A THR of HOLD_LENGTH samples on bank 1 holds the faulting THR back, so
# that the fault comes 30 to 37 cycles after the divide enters execute. The
# descriptors of banks 1 and 0 are in t0 and t1, the length in t2.
        .macro  LATE_ARRIVAL gap
        HOLD_BACK thr, t0, t1
        FILL    \gap
irq_trap_alu_divide_end_\gap:
        UNDER_divide
        FILL    AFTER
        .set    INTERRUPTS, INTERRUPTS + 1
        .endm

# The configuration write 4 instructions after the THR is in execute in the
# fault cycle F, so the cluster drops it and it traps as illegal in its
# memory stage, where the fault interrupt is due as well. The external
# interrupt is swept around it: a stale arm in slot s before the write
# arrives s - 4 cycles from the write's execute cycle and a doorbell in slot
# s arrives s - 2 from it. Gap g makes that 3 - g. The doorbell takes the
# slot of the THR's own offset.
        .macro  DROP_ARRIVAL gap
        .if     \gap == 3
        FILL    4
        VALU    OP_THR, LM_ONE
        FILL    1
        sw      s10, 0(a5)
        FILL    1
        .elseif \gap < 3
        FILL    4
        VALU    OP_THR, LM_ONE
        FILL    2 - \gap
        sw      s10, 0(s9)
        FILL    \gap
        .else
        FILL    7 - \gap
        sw      s10, 0(s9)
        FILL    \gap - 4
        VALU    OP_THR, LM_ONE
        FILL    3
        .endif
irq_trap_ext_drop_\gap:
        .insn r 0x0b, 1, CFG_POST, x0, zero, x0
        FILL    AFTER
        .endm

# Later arrivals come from MAC_FAULT, raised 14 cycles after the execute
# cycle of a COPY from bank 4 into bank 5 that is refused at its first
# store. Gap g puts the write in execute g - 6 cycles after the COPY, and
# the interrupt arrives 20 - g cycles from it.
        .macro  DROP_LATE_ARRIVAL gap
        VMAC    MOP_COPY, 0
        FILL    \gap - 11
        VALU    OP_THR, LM_ONE
        FILL    3
irq_trap_ext_drop_\gap:
        .insn r 0x0b, 1, CFG_POST, x0, zero, x0
        FILL    AFTER + 4
        .endm

# ============================================================================
# Program
# ============================================================================

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0

# One THR on loaded samples, so that the retire log is compared as well
        LOAD_BANKS 2, MBP_OWNER_ALU
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        VCFG    CFG_A0, DESC0(0, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 64
        li      a1, 100
        VALU    OP_THR, LM_ONE
        WAIT_RETIRED 1

# Later THRs read bank 0 and fault
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, FAULT_LENGTH
        li      a1, 0
        UNDER_SETUP
        STALE_SETUP
        ENABLE_INTERRUPTS MBP_IRQ_TRIG_STALE | MBP_IRQ_C2H_BELL | MBP_IRQ_MAC_FAULT, MIE_ALU_FAULT | MIE_MEIE

# Fault interrupt across every trap
        ALL_KINDS FAULT_SWEEP

# Refused stores, for the later arrivals
        CHECK_LOG
        RESTART_LOG
        VCFG    CFG_A0, DESC0(0, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 0, LINEAR, 1)
        ALL_KINDS STORE_FAULT_SWEEP
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        CHECK_LOG
        RESTART_LOG

# Across the last cycles of a divide
        li      t0, DESC0(0, 1, LINEAR, 1)
        li      t1, DESC0(0, 0, LINEAR, 1)
        li      t2, HOLD_LENGTH
        .irp    gap, 0, 1, 2, 3, 4, 5, 6, 7
        LATE_ARRIVAL \gap
        .endr
        CHECK_LOG

# External interrupt across a dropped push
        .irp    gap, 0, 1, 2, 3, 4, 5, 6, 7
        DROP_ARRIVAL \gap
        .endr
        li      a0, COPY_LENGTH
        .irp    gap, 12, 13, 14, 15, 16
        DROP_LATE_ARRIVAL \gap
        .endr

        FINAL_CHECKS
        li      a0, 1
        j       mbp_exit

# ============================================================================
# Trap handler
# ============================================================================

# Exceptions step over the trapping instruction. The external interrupt
# clears its three sources and the MAC fault, and the ALU fault interrupt clears the fault and waits
# until the status shows it cleared.
        .balign 4
handler:
        HANDLER_ENTRY
        slli    t4, t3, 1
        li      t5, 0x10 << 1
        bgeu    t4, t5, 2f
        li      t4, MBP_IRQ_TRIG_STALE | MBP_IRQ_C2H_BELL | MBP_IRQ_MAC_FAULT
        sw      t4, 0(s11)
        CLEAR_FAULT MBP_VMAC_BASE
        mret
2:      CLEAR_FAULT MBP_VALU_BASE
        mret

        .bss
        .balign 4
scratch:
        .space  4
trap_log:
        .space  12 * 320
