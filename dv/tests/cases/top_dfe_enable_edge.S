# ============================================================================
# top_dfe_enable_edge.S  Beats around the writes that disable and enable
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    ROUNDS,         12

# Register use: s0 round. Round r places both writes at phase r mod 6 of
# mcycle, so over six rounds a beat is offered in every cycle from the one
# of the write to five after it.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 9, 0, DFE_BUFFER(0, 0, 12), 0, 0, 0, 0x6161, 19
        DFE_RUN 0, 0
        li      s0, 0

round:
        li      a0, 0
        call    place_write
        li      t1, 20
1:      addi    t1, t1, -1
        bnez    t1, 1b
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        li      a0, DFE_ENABLE
        call    place_write
        li      t1, 20
2:      addi    t1, t1, -1
        bnez    t1, 2b
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        addi    s0, s0, 1
        li      t0, ROUNDS
        bltu    s0, t0, round

        li      t1, 30
3:      addi    t1, t1, -1
        bnez    t1, 3b
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_XBAR_WR_COUNT(0)
        GETREG  a5, MBP_DFE_STATUS(0)
        li      a0, 1
        j       mbp_exit

# Writes a0 to DFE_CTRL of channel 0 after (mcycle + s0) mod 6 nops
place_write:
        li      t0, MBP_DFE_CTRL(0)
        li      t1, 6
        csrr    t2, mcycle
        add     t2, t2, s0
        remu    t2, t2, t1
        slli    t2, t2, 2
        la      t3, .Lsled_end
        sub     t3, t3, t2
        jr      t3
        .rept   6
        nop
        .endr
.Lsled_end:
        sw      a0, 0(t0)
        ret

        DFE_LIBRARY
