# ============================================================================
# top_mac_overtake.S  Store bank handed over behind an overtaking retire
# ============================================================================

#include "top_overtake_macros.inc"

        .text
        .globl  main
main:
        mv      s0, ra
        OVERTAKE_SETUP

# Every operation with element stores, then CMAC and MAG2 with one dump,
# each followed by CMAC, MAG2 and SEARCH without stores. A CMAC or MAG2
# behind element stores retires one cycle ahead, behind a dump three, and a
# SEARCH behind a dump two. Each pair hands over once when the count first
# moves and once when it counts the young operation.
        .irp    store, MOP_CMUL, MOP_COPY, MOP_BFLY
        OVERTAKE \store, MOP_CMAC, 1, 1
        OVERTAKE \store, MOP_CMAC, 2, 2
        OVERTAKE \store, MOP_MAG2, 1, 1
        OVERTAKE \store, MOP_MAG2, 2, 2
        OVERTAKE \store, MOP_SEARCH, 1, 2
        OVERTAKE \store, MOP_SEARCH, 2, 2
        .endr

        .irp    store, MOP_CMAC, MOP_MAG2
        OVERTAKE \store, MOP_CMAC, 1, 1
        OVERTAKE \store, MOP_CMAC, 2, 4
        OVERTAKE \store, MOP_MAG2, 1, 1
        OVERTAKE \store, MOP_MAG2, 2, 4
        OVERTAKE \store, MOP_SEARCH, 1, 2
        OVERTAKE \store, MOP_SEARCH, 2, 4
        .endr

        OVERTAKE_END
        li      a0, 1
        mv      ra, s0
        ret
