# ============================================================================
# top_irq_host.S  Interrupt line to the host, set and cleared
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    GAP,            8
        .equ    HANDOVER,       0x55
        .equ    HOST_TIME,      1500

# TRIG_STALE is raised by arming trigger 15 for index 2^48 - 1, which is
# before the next index 0 of channel 0, never started

        .text
        .globl  main
main:
        SETREG  MBP_EVT_IRQ_EN_HOST, MBP_IRQ_TRIG_STALE
        call    pause
        call    raise
        call    pause
        SETREG  MBP_EVT_IRQ_STATUS, MBP_IRQ_TRIG_STALE
        call    pause
        call    raise
        call    pause
        SETREG  MBP_EVT_IRQ_EN_HOST, 0
        call    pause
        SETREG  MBP_EVT_IRQ_EN_HOST, MBP_IRQ_TRIG_STALE | MBP_IRQ_H2C_BELL
        call    pause

# A second event while the bit is set, and a clear written in the cycle the
# source sets it, which leaves the bit set
        call    raise
        call    pause
        li      t0, MBP_EVT_TRIG_INDEX_LO(15)
        li      t1, -1
        li      t2, 1
        li      t3, MBP_EVT_IRQ_STATUS
        li      t4, MBP_IRQ_TRIG_STALE
        sw      t2, -4(t0)
        nop
        sw      t4, 0(t3)
        call    pause
        GETREG  a5, MBP_EVT_IRQ_STATUS
        GETREG  a5, MBP_EVT_IRQ_EN_HOST

# Hand-over to the host, which clears and masks the line while the
# controller stays off the register bus
        SETREG  MBP_MBX_C2H_MSG(1), HANDOVER
        li      t1, HOST_TIME
1:      addi    t1, t1, -1
        bnez    t1, 1b
        li      a0, 1
        j       mbp_exit

raise:
        li      t0, MBP_EVT_TRIG_INDEX_LO(15)
        li      t1, -1
        sw      t1, 0(t0)
        sw      t1, 4(t0)
        li      t1, 1
        sw      t1, -4(t0)
        ret

pause:
        li      t1, GAP
1:      addi    t1, t1, -1
        bnez    t1, 1b
        ret
