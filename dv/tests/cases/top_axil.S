# ============================================================================
# top_axil.S  Controller store bursts beside host register traffic
# ============================================================================

#include "top_macros.inc"

        .equ    BURSTS,         300

        .text
        .globl  main
main:
        li      a1, MBP_MBX_C2H_MSG(1)
        li      x31, BURSTS
        li      x5, 1
        li      x6, 2
        li      x7, 3
        li      x8, 4
        li      x9, 5
        li      x12, 6
        li      x13, 7
        li      x14, 8
        li      x15, 9
        li      x16, 10
        li      x17, 11
        li      x18, 12
        li      x19, 13
        li      x20, 14
        li      x21, 15
        li      x22, 16
        li      x23, 17
        li      x24, 18
        li      x25, 19
        li      x26, 20
        li      x27, 21
        li      x28, 22
        li      x29, 23
        li      x30, 24

# One store a cycle, so the host waits for the loop branch
1:
        sw      x5, 0(a1)
        sw      x6, 0(a1)
        sw      x7, 0(a1)
        sw      x8, 0(a1)
        sw      x9, 0(a1)
        sw      x12, 0(a1)
        sw      x13, 0(a1)
        sw      x14, 0(a1)
        sw      x15, 0(a1)
        sw      x16, 0(a1)
        sw      x17, 0(a1)
        sw      x18, 0(a1)
        sw      x19, 0(a1)
        sw      x20, 0(a1)
        sw      x21, 0(a1)
        sw      x22, 0(a1)
        sw      x23, 0(a1)
        sw      x24, 0(a1)
        sw      x25, 0(a1)
        sw      x26, 0(a1)
        sw      x27, 0(a1)
        sw      x28, 0(a1)
        sw      x29, 0(a1)
        sw      x30, 0(a1)
        addi    x31, x31, -1
        bnez    x31, 1b

        li      a0, 1
        j       mbp_exit
