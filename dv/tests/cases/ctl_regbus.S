# ============================================================================
# ctl_regbus.S  Register loads and stores through the register bus
# ============================================================================

#include "ctl_macros.inc"

        .text
        .globl  main
main:
        li      a5, TB_BASE
        li      s1, REG_BASE
        li      s2, MBX_BASE

        # Read-only and read-write registers
        lw      a1, 0(s1)
        EXPECT  a1, 0x4D425001, 1
        lw      a1, 8(s1)
        EXPECT  a1, 0, 2
        li      a2, 0x600D
        sw      a2, TB_SCRATCH(a5)
        lw      a1, TB_SCRATCH(a5)
        EXPECT  a1, 0x600D, 3

        # A store followed at once by a load of the same register
        li      a2, 0xCAFE0001
        sw      a2, TB_SCRATCH(a5)
        lw      a1, TB_SCRATCH(a5)
        addi    a1, a1, 1
        EXPECT  a1, 0xCAFE0002, 4

        # Mailbox: the controller writes its own words, reads both
        li      a2, 0x1111
        sw      a2, 0x14(s2)
        lw      a1, 0x14(s2)
        EXPECT  a1, 0x1111, 5
        lw      a1, 0x04(s2)
        EXPECT  a1, 0x48324301, 6
        sw      a2, 0x04(s2)
        lw      a1, 0x04(s2)
        EXPECT  a1, 0x48324301, 7
        sw      a2, 0x24(s2)
        sw      a2, 0x20(s2)
        lw      a1, 0x24(s2)
        EXPECT  a1, 0, 8

        # A register load is made in MEM, two cycles after the mcycle read
        csrr    t0, mcycle
        lw      a1, TB_CYCLE(a5)
        sub     a1, a1, t0
        EXPECT  a1, 2, 9

        # Back-to-back register and DTCM loads
        li      s0, DTCM_BASE + 0x600
        li      a2, 0x5151
        sw      a2, 0(s0)
        lw      a1, 0(s1)
        lw      a3, 0(s0)
        lw      a4, TB_SCRATCH(a5)
        add     a1, a1, a3
        add     a1, a1, a4
        EXPECT  a1, 0x4D425001 + 0x5151 + 0xCAFE0001, 10

        li      a0, 1
        ret
