# ============================================================================
# top_fe4_reset.S  Resets of channels 2 and 3 beside running channels
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    ROUNDS,         12
        .equ    BEAT_PHASE,     2
        .equ    GROUP_COUNT_LO, 0x50000000
        .equ    GROUP_COUNT_HI, 0x000A
        .equ    GROUP_OUTPUTS,  600
        .equ    COUNT_LO,       0x10
        .equ    COUNT_HI,       0x14

# Preset write, release write and, in the first cycle out of reset, a read
# (lw) or a write (sw of t6) of DFE_COUNT_LO. The release write is placed
# from mcycle, k mod 6 + 1 cycles ahead of a beat in round k.
        .macro  RELEASE access
        li      t3, 6
        csrr    t2, mcycle
        remu    t2, t2, t3
        remu    t4, s0, t3
        add     t2, t2, t4
        li      t4, BEAT_PHASE + 12
        sub     t2, t4, t2
        remu    t2, t2, t3
        slli    t2, t2, 2
        la      t0, .Lrelease\@
        sub     t0, t0, t2
        jr      t0
        nop
        nop
        nop
        nop
        nop
        nop
.Lrelease\@:
        sw      s4, COUNT_LO(s2)
        sw      t1, 0(s2)
        .ifc    \access, lw
        lw      a5, COUNT_LO(s2)
        .else
        sw      t6, COUNT_LO(s2)
        .endif
        .endm

# Register use: s0 round, s1 channel under reset, s2 its DFE_CTRL, s3 the
# count that ends the round's wait, s4 the round's counter preset.
#
# Channels 0 and 2 share bank 0 and channels 1 and 3 bank 1, with beats in
# the same cycles, so channels 2 and 3 store every output one cycle after
# the channel below them. Channel 2 and then channel 3 is reset alone and
# released with a new counter preset while the others keep running. Even
# rounds read DFE_COUNT in the first cycle out of reset, which must give the
# preset, and odd rounds write it there, which must change nothing.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        DFE_SETUP 0, 5, 0, DFE_BUFFER(0, 0, 11), 0, 0, 0, 0x31415, 18
        DFE_SETUP 1, 7, 0, DFE_BUFFER(1, 1, 11), 0, 0, 0, 0x27182, 18
        DFE_SETUP 2, 9, 0, DFE_BUFFER(0, 0, 11), 2048, 0, 0, 0x16180, 18
        DFE_SETUP 3, 12, 0, DFE_BUFFER(1, 1, 11), 2048, 0, 0, 0x14142, 18
        GROUP_RELEASE 0xF

        li      s1, 2
.Lchannel:
        li      s0, 0
        li      s3, 100
        slli    s2, s1, 8
        li      t0, MBP_DFE_CTRL(0)
        add     s2, s2, t0
.Lround:
        lw      t1, COUNT_LO(s2)
        bltu    t1, s3, .Lround
        li      t1, DFE_RESET | DFE_ENABLE
        sw      t1, 0(s2)
        slli    s4, s0, 12
        slli    t1, s1, 20
        or      s4, s4, t1
        addi    t6, s4, 0x7FF
        li      t1, DFE_ENABLE
        andi    t2, s0, 1
        bnez    t2, .Lodd
        RELEASE lw
        EXPECT_REG a5, s4, 2
        j       .Lround_end
.Lodd:
        RELEASE sw
        lw      a5, COUNT_HI(s2)
        lw      a5, COUNT_LO(s2)
        sub     a5, a5, s4
        li      t0, 2
        bltu    a5, t0, .Lround_end
        li      a0, 3
        j       mbp_exit
.Lround_end:
        addi    s3, s4, 60
        addi    s0, s0, 1
        li      t0, ROUNDS
        blt     s0, t0, .Lround
.Lwait_last:
        lw      t1, COUNT_LO(s2)
        bltu    t1, s3, .Lwait_last
        addi    s1, s1, 1
        li      t0, 4
        blt     s1, t0, .Lchannel

# All four stopped, preset alike and started in one write
        GROUP_HALT 0xF
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a3, MBP_DFE_COUNT_LO(1)
        GETREG  a3, MBP_DFE_COUNT_LO(2)
        GETREG  a3, MBP_DFE_COUNT_LO(3)
        li      s1, 0
1:      slli    s2, s1, 8
        li      t0, MBP_DFE_CTRL(0)
        add     s2, s2, t0
        li      t1, GROUP_COUNT_LO
        sw      t1, COUNT_LO(s2)
        li      t1, GROUP_COUNT_HI
        sw      t1, COUNT_HI(s2)
        addi    s1, s1, 1
        li      t0, 4
        blt     s1, t0, 1b
        GROUP_RELEASE 0xF
        li      t2, GROUP_COUNT_LO + GROUP_OUTPUTS
        WAIT_COUNT 3, t2
        GROUP_HALT 0xF
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a4, MBP_DFE_COUNT_LO(3)
        EXPECT_REG a3, a4, 3
        EXPECT_NO_OVERRUN 4
        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_WR_COUNT(1)
        li      a0, 1
        j       mbp_exit

        DFE_LIBRARY
