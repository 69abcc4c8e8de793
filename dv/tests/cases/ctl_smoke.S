# ============================================================================
# ctl_smoke.S  First instructions, forwarding and a store to the mailbox
# ============================================================================

#include "ctl_macros.inc"

        .text
        .globl  main
main:
        li      a1, 5
        addi    a2, a1, 7
        add     a3, a2, a1
        EXPECT  a3, 17, 2
        li      t0, DTCM_BASE + 0x800
        sw      a3, 0(t0)
        lw      a4, 0(t0)
        addi    a4, a4, 1
        EXPECT  a4, 18, 3
        li      a0, 1
        ret
