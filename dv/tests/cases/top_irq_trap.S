# ============================================================================
# top_irq_trap.S  External interrupt swept across precise traps
# ============================================================================

#include "top_irq_trap.inc"

        .equ    LOAD_LIST,      0x00001000

# ============================================================================
# Sweep
# ============================================================================

# The stale arm raises TRIG_STALE three cycles after its memory stage, so the
# interrupt is due 4 cycles after the arm's execute cycle. Gap g puts the
# instruction under test in execute 1 + g cycles after the arm, and the
# interrupt arrives 3 - g cycles from that execute cycle.
#
# MAC_FAULT reaches the controller later than a stale arm can. The COPY's
# first store, to bank 5, is refused, so the interrupt is due 14 cycles after
# the COPY's execute cycle. Gap g puts the instruction under test in execute
# g - 9 cycles after the COPY, and the interrupt arrives 23 - g cycles from
# that execute cycle. The longer tail keeps the next COPY clear of the fault.
        .macro  SWEEP kind, traps
        .irp    gap, 0, 1, 2, 3, 4, 5, 6, 7
        ARRIVAL stale, irq_trap_ext, \kind, \gap, \traps
        .endr
        .irp    gap, 15, 16, 17, 18, 19
        ARRIVAL copy, irq_trap_ext, \kind, \gap, \traps, lead=10, tail=4
        .endr
        .endm

# ============================================================================
# Program
# ============================================================================

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        UNDER_SETUP
        STALE_SETUP
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 5
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_DMA, MBP_OWNER_MAC
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        li      a0, 256
        li      a1, 0
        ENABLE_INTERRUPTS MBP_IRQ_TRIG_STALE | MBP_IRQ_MAC_FAULT, MIE_MEIE
        ALL_KINDS SWEEP, load_accepted

        CHECK_LOG
        FINAL_CHECKS
        li      a0, 1
        j       mbp_exit

# ============================================================================
# Trap handler
# ============================================================================

# Exceptions step over the trapping instruction. The interrupt clears both
# sources and the MAC fault, and returns to the interrupted instruction.
        .balign 4
handler:
        HANDLER_ENTRY
        li      t4, MBP_IRQ_TRIG_STALE | MBP_IRQ_MAC_FAULT
        sw      t4, 0(s11)
        CLEAR_FAULT MBP_VMAC_BASE
        mret

        .bss
        .balign 4
scratch:
        .space  4
trap_log:
        .space  12 * 2 * 13 * 16
