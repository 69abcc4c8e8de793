# ============================================================================
# top_mac_overtake_bfly4.S  Store bank handed over behind a held retire
# ============================================================================

#include "top_overtake_macros.inc"

        .text
        .globl  main
main:
        mv      s0, ra
        OVERTAKE_SETUP
        VMCFG   CFG_A1, DESC1_PAIRED(2)
        VMCFG   CFG_B1, DESC1_PAIRED(2)

# A BFLY4 of 2 butterflies followed by CMAC, MAG2 and SEARCH without stores,
# which start rule 5 holds until they retire with the BFLY4, so the count
# moves by two at once
        .irp    young, MOP_CMAC, MOP_MAG2, MOP_SEARCH
        OVERTAKE MOP_BFLY4, \young, 1, 4
        OVERTAKE MOP_BFLY4, \young, 2, 4
        .endr

        OVERTAKE_END
        li      a0, 1
        mv      ra, s0
        ret
