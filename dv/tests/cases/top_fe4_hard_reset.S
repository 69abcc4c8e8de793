# ============================================================================
# top_fe4_hard_reset.S  Four channels storing into banks owned by FE
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    OUTPUTS,        1200

# Each channel stores into a bank of its own at decimation 1, one cycle
# after the channel below it. The hook cuts this run with one-cycle hard
# resets, so only the last run reaches the end.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_FE
        DFE_SETUP 0, 11, 0, DFE_BUFFER(0, 0, 10), 0, 0, 0, 0x5151, 18
        DFE_SETUP 1, 13, 0, DFE_BUFFER(1, 1, 10), 0, 0, 0, 0x5252, 18
        DFE_SETUP 2, 15, 0, DFE_BUFFER(2, 2, 10), 0, 0, 0, 0x5353, 18
        DFE_SETUP 3, 17, 0, DFE_BUFFER(3, 3, 10), 0, 0, 0, 0x5454, 18
        GROUP_RELEASE 0xF

        li      t2, OUTPUTS
        WAIT_COUNT 3, t2
        GROUP_HALT 0xF
        EXPECT_NO_OVERRUN 2
        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_WR_COUNT(3)
        li      a0, 1
        j       mbp_exit

        DFE_LIBRARY
