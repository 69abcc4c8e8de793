# ============================================================================
# top_fe4_guard.S  Interrupt guard on a channel that waits for its bank
# ============================================================================

#include "top_fe4_guard.inc"

        .equ    AHEAD,          12
        .equ    DELAYS,         65

# The doorbell is swept over the AHEAD samples before the trigger, up to
# the last delay that still reaches the WFI before the trigger sample

        .text
        .globl  main
main:
        GUARD_SETUP
        li      s1, 0
        li      s5, AHEAD
        li      s6, DELAYS
.Lsweep:
        call    start_round
        la      s4, .Lsweep_next
        call    arm_trigger
        GUARD_RING
.Lsweep_next:
        addi    s1, s1, 1
        blt     s1, s6, .Lsweep
        GUARD_FINISH DELAYS

        GUARD_LIBRARY
