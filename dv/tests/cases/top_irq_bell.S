# ============================================================================
# top_irq_bell.S  Status, irq_o and interrupt timing of the C2H doorbell
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    GAP,            8

# Register use: s3 interrupts taken, s4 where the handler resumes

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s3, 0
        li      a4, 0
        SETREG  MBP_EVT_IRQ_EN_HOST, MBP_IRQ_C2H_BELL

# Status in the three cycles after the doorbell write, and after its clear
        li      t0, MBP_MBX_C2H_BELL
        li      t1, 1
        li      t2, MBP_EVT_IRQ_STATUS
        li      t3, MBP_IRQ_C2H_BELL
        sw      t1, 0(t0)
        lw      a1, 0(t2)
        lw      a2, 0(t2)
        lw      a3, 0(t2)
        call    pause
        sw      t3, 0(t2)
        lw      a1, 0(t2)
        lw      a2, 0(t2)
        call    pause

# Taken as the controller's interrupt while it runs, and while it waits
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_C2H_BELL
        li      t0, 1 << 11
        csrw    mie, t0
        csrsi   mstatus, 8
        la      s4, waiting
        li      t0, MBP_MBX_C2H_BELL
        li      t1, 1
        sw      t1, 0(t0)
        .rept   12
        addi    a4, a4, 1
        .endr
waiting:
        la      s4, done
        li      t0, MBP_MBX_C2H_BELL
        li      t1, 1
        sw      t1, 0(t0)
        wfi
        j       done
done:
        mv      a0, s3
        EXPECT  a0, 2, 2
        li      a0, 1
        j       mbp_exit

pause:
        li      t1, GAP
1:      addi    t1, t1, -1
        bnez    t1, 1b
        ret

        .balign 4
handler:
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_C2H_BELL
        sw      t1, 0(t0)
        addi    s3, s3, 1
        csrw    mepc, s4
        mret
