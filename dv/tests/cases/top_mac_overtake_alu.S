# ============================================================================
# top_mac_overtake_alu.S  Store bank handed to the ALU behind an overtaking retire
# ============================================================================

#include "top_overtake_macros.inc"

        .text
        .globl  main
main:
        mv      s0, ra
        OVERTAKE_ALU_SETUP

# The pairs of top_mac_overtake. A CMAC or MAG2 behind element stores
# retires one cycle ahead, behind a dump three, and a SEARCH behind a dump
# two. Each pair hands over once when the count first moves and once when it
# counts the young operation.
        .irp    store, MOP_CMUL, MOP_COPY, MOP_BFLY
        OVERTAKE_ALU_PAIR \store, MOP_CMAC, 1, 1, 10
        OVERTAKE_ALU_PAIR \store, MOP_CMAC, 2, 2, 11
        OVERTAKE_ALU_PAIR \store, MOP_MAG2, 1, 1, 10
        OVERTAKE_ALU_PAIR \store, MOP_MAG2, 2, 2, 11
        OVERTAKE_ALU_PAIR \store, MOP_SEARCH, 1, 2, 11
        OVERTAKE_ALU_PAIR \store, MOP_SEARCH, 2, 2, 11
        .endr

        .irp    store, MOP_CMAC, MOP_MAG2
        OVERTAKE_ALU_PAIR \store, MOP_CMAC, 1, 1, 10
        OVERTAKE_ALU_PAIR \store, MOP_CMAC, 2, 4, 13
        OVERTAKE_ALU_PAIR \store, MOP_MAG2, 1, 1, 10
        OVERTAKE_ALU_PAIR \store, MOP_MAG2, 2, 4, 13
        OVERTAKE_ALU_PAIR \store, MOP_SEARCH, 1, 2, 11
        OVERTAKE_ALU_PAIR \store, MOP_SEARCH, 2, 4, 13
        .endr

# A BFLY4 of 2 butterflies, which start rule 5 makes retire with the young
# operation, so the count moves by two at once
        .irp    young, MOP_CMAC, MOP_MAG2, MOP_SEARCH
        OVERTAKE_ALU_PAIR MOP_BFLY4, \young, 1, 4, 13
        OVERTAKE_ALU_PAIR MOP_BFLY4, \young, 2, 4, 13
        .endr

        OVERTAKE_ALU_END
        li      a0, 1
        mv      ra, s0
        ret
