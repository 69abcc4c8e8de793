# ============================================================================
# top_own_collide.S  Controller ownership commands beside the host's
# ============================================================================

#include "top_macros.inc"

        .equ    LP0_START,      0x7C0
        .equ    LP0_END,        0x7C1
        .equ    LP0_COUNT,      0x7C2
        .equ    PASSES,         64
        .equ    BANK,           7

        .text
        .globl  main
main:
        li      a1, MBP_MBX_C2H_MSG(1)
        li      a2, MBP_XBAR_OWN_CMD
        li      s0, MBP_OWN_CMD(MBP_OWN_CLAIM, BANK, MBP_OWNER_NONE, MBP_OWNER_ALU)
        li      s1, MBP_OWN_CMD(MBP_OWN_RELEASE, BANK, MBP_OWNER_ALU, MBP_OWNER_NONE)
        li      s2, 0
        li      s3, 0
        la      t0, 1f
        csrw    LP0_START, t0
        la      t0, 2f
        csrw    LP0_END, t0
        li      t0, PASSES
        csrw    LP0_COUNT, t0

# The bus is free only in the cycle after each command, so a waiting host
# command is served exactly then, while the controller's is in flight
1:
        sw      s0, 0(a2)
        addi    s2, s2, 1
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s2, 0(a1)
        sw      s1, 0(a2)
        addi    s3, s3, 1
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
        sw      s3, 0(a1)
2:      sw      s3, 0(a1)

# Every command of the controller was taken and the bank is free again
        EXPECT  s2, PASSES, 2
        EXPECT  s3, PASSES, 3
        li      t0, MBP_XBAR_OWN_TABLE
        lw      t1, 0(t0)
        srli    t1, t1, 4 * BANK
        EXPECT  t1, 0, 4

        li      a0, 1
        j       mbp_exit
