# ============================================================================
# top_irq_trap.S  External interrupt swept across precise traps
# ============================================================================

#include "top_irq_trap.inc"

# ============================================================================
# Sweep
# ============================================================================

# The stale arm raises TRIG_STALE three cycles after its memory stage, so the
# interrupt is due 4 cycles after the arm's execute cycle. Gap g puts the
# instruction under test in execute 1 + g cycles after the arm, and the
# interrupt arrives 3 - g cycles from that execute cycle.
        .macro  ARRIVAL kind, gap, traps
        sw      s10, 0(s9)
        FILL    \gap
irq_trap_ext_\kind\()_\gap:
        UNDER_\kind
        FILL    AFTER
        SETTLE  \kind
        .set    TRAPS, TRAPS + \traps
        .set    INTERRUPTS, INTERRUPTS + 1
        .endm

        .macro  SWEEP kind, traps
        .irp    gap, 0, 1, 2, 3, 4, 5, 6, 7
        ARRIVAL \kind, \gap, \traps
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
        li      t0, MBP_EVT_IRQ_EN_CTL
        li      t1, MBP_IRQ_TRIG_STALE
        sw      t1, 0(t0)
        li      t0, MIE_MEIE
        csrw    mie, t0
        csrsi   mstatus, MSTATUS_MIE

# Refused register accesses, found in the memory stage
        SWEEP   load_refused, 1
        SWEEP   load_unmapped, 1
        SWEEP   store_refused, 1
        SWEEP   store_rejected, 1

# Misaligned and access faults, found in execute
        SWEEP   load_misaligned, 1
        SWEEP   store_misaligned, 1
        SWEEP   load_reg_misaligned, 1
        SWEEP   load_itcm, 1
        SWEEP   store_unmapped, 1
        SWEEP   load_byte_reg, 1

# ECALL, EBREAK, illegal instruction and a divide
        SWEEP   ecall, 1
        SWEEP   ebreak, 1
        SWEEP   illegal, 1
        SWEEP   divide, 0

# Accepted register load and store
        SWEEP   load_accepted, 0
        SWEEP   store_accepted, 0

        CHECK_LOG
        FINAL_CHECKS
        li      a0, 1
        j       mbp_exit

# ============================================================================
# Trap handler
# ============================================================================

# Exceptions step over the trapping instruction. The interrupt clears
# TRIG_STALE and returns to the interrupted instruction.
        .balign 4
handler:
        LOG_ENTRY
        bltz    t3, 1f
        addi    t4, t4, 4
        csrw    mepc, t4
        mret
1:      li      t4, MBP_IRQ_TRIG_STALE
        sw      t4, 0(s11)
        mret

        .bss
        .balign 4
scratch:
        .space  4
trap_log:
        .space  12 * 2 * 8 * 16
