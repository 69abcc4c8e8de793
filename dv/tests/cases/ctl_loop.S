# ============================================================================
# ctl_loop.S  Hardware loops: counts, nesting, loop-end branches and traps
# ============================================================================

#include "ctl_macros.inc"

        .text
        .globl  main
main:
        li      a5, TB_BASE
        la      a1, trap_entry
        csrw    mtvec, a1
        li      s6, 0
        li      s0, DTCM_BASE + 0x300

# ============================================================================
# One loop, without overhead
# ============================================================================
        li      s1, 0
        li      s2, 0
        la      a1, 1f
        csrw    lp0start, a1
        la      a1, 2f
        csrw    lp0end, a1
        li      a1, 5
        csrw    lp0count, a1
        nop
        csrr    t0, mcycle
        nop
1:      addi    s1, s1, 1
        addi    s2, s2, 2
2:      addi    s2, s2, 1
        csrr    t1, mcycle
        EXPECT  s1, 5, 1
        EXPECT  s2, 15, 2
        sub     t1, t1, t0
        EXPECT  t1, 17, 3
        csrr    a1, lp0count
        EXPECT  a1, 0, 4

        # The count seen inside the body counts down once per pass
        mv      a2, s0
        la      a1, 1f
        csrw    lp0start, a1
        la      a1, 2f
        csrw    lp0end, a1
        li      a1, 4
        csrw    lp0count, a1
        nop
        nop
1:      csrr    a3, lp0count
        sw      a3, 0(a2)
2:      addi    a2, a2, 4
        lw      a3, 0(s0)
        EXPECT  a3, 4, 5
        lw      a3, 12(s0)
        EXPECT  a3, 1, 6

        # A one-instruction body
        li      s1, 0
        la      a1, 1f
        csrw    lp0start, a1
        csrw    lp0end, a1
        li      a1, 7
        csrw    lp0count, a1
        nop
        nop
1:      addi    s1, s1, 3
        EXPECT  s1, 21, 7

# ============================================================================
# Nested loops, and both loops ending on one instruction
# ============================================================================
        li      s1, 0
        li      s2, 0
        la      a1, 3f
        csrw    lp1start, a1
        la      a1, 4f
        csrw    lp1end, a1
        li      a1, 3
        csrw    lp1count, a1
        la      a1, 1f
        csrw    lp0start, a1
        la      a1, 2f
        csrw    lp0end, a1
3:      li      a1, 4
        csrw    lp0count, a1
        nop
        nop
1:      addi    s1, s1, 1
2:      nop
4:      addi    s2, s2, 1
        EXPECT  s1, 12, 10
        EXPECT  s2, 3, 11

        li      s1, 0
        la      a1, 3f
        csrw    lp1start, a1
        la      a1, 2f
        csrw    lp1end, a1
        li      a1, 2
        csrw    lp1count, a1
        la      a1, 1f
        csrw    lp0start, a1
        la      a1, 2f
        csrw    lp0end, a1
3:      li      a1, 3
        csrw    lp0count, a1
        nop
        nop
1:      nop
2:      addi    s1, s1, 1
        EXPECT  s1, 6, 12
        csrr    a1, lp1count
        EXPECT  a1, 0, 13

# ============================================================================
# A taken branch at the loop end keeps the count
# ============================================================================
        li      s1, 0
        la      a1, 1f
        csrw    lp0start, a1
        la      a1, 2f
        csrw    lp0end, a1
        li      a1, 5
        csrw    lp0count, a1
        nop
        nop
1:      addi    s1, s1, 1
        addi    a2, s1, -3
2:      beqz    a2, 3f
        j       loop_fail
3:      EXPECT  s1, 3, 20
        csrr    a1, lp0count
        EXPECT  a1, 3, 21

        # A jump at the loop end
        li      a1, 2
        csrw    lp0count, a1
        li      s1, 0
        la      a1, 1f
        csrw    lp0start, a1
        la      a1, 2f
        csrw    lp0end, a1
        nop
        nop
1:      addi    s1, s1, 1
2:      j       3f
        j       loop_fail
3:      EXPECT  s1, 1, 22
        csrr    a1, lp0count
        EXPECT  a1, 2, 23
        csrw    lp0count, x0

# ============================================================================
# A trap at the loop end keeps the count, and the loop goes on after MRET
# ============================================================================

        # The handler points a4 at the DTCM and returns to the faulting load
        li      s1, 0
        li      a4, 0x30000
        la      a1, 1f
        csrw    lp0start, a1
        la      a1, 2f
        csrw    lp0end, a1
        li      a1, 4
        csrw    lp0count, a1
        nop
        nop
1:      addi    s1, s1, 1
2:      lw      a3, 0(a4)
        EXPECT  s1, 4, 30
        EXPECT  s6, 1, 31
        EXPECT  s3, 5, 32
        EXPECT  s5, 4, 33

        # Refused in MEM by the register bus: the count taken in EX is given back
        li      s1, 0
        li      a4, GLB_CTRL_ADDR
        la      a1, 1f
        csrw    lp0start, a1
        la      a1, 2f
        csrw    lp0end, a1
        li      a1, 4
        csrw    lp0count, a1
        nop
        nop
1:      addi    s1, s1, 1
2:      sw      s1, 0(a4)
        EXPECT  s1, 4, 34
        EXPECT  s6, 2, 35
        EXPECT  s3, 7, 36
        EXPECT  s5, 4, 37
        lw      a3, TB_SCRATCH(a5)
        EXPECT  a3, 4, 38

# ============================================================================
# A loop register write at a takes effect for fetches from a+12
# ============================================================================
        li      s1, 0
        csrw    lp0end, x0
        la      a1, 1f
        csrw    lp0start, a1
        li      a1, 3
        csrw    lp0count, a1
        la      a1, 1f
        la      a2, 2f
        csrw    lp0end, a2
        nop
2:      addi    s1, s1, 1
        EXPECT  s1, 1, 40
        csrr    a1, lp0count
        EXPECT  a1, 3, 41

        li      s1, 0
        la      a1, 1f
        csrw    lp0start, a1
        la      a2, 1f
        csrw    lp0end, a2
        nop
        nop
1:      addi    s1, s1, 1
        EXPECT  s1, 3, 42
        csrw    lp0end, x0

        li      a0, 1
        ret

loop_fail:
        li      a0, 97
        j       mbp_exit

# ============================================================================
# Trap handler: fixes a4 and resumes at the trapping instruction
# ============================================================================
        .balign 4
trap_entry:
        csrr    s3, mcause
        csrr    s4, mepc
        addi    s6, s6, 1
        csrr    s5, lp0count
        li      t4, 5
        bne     s3, t4, 1f
        li      a4, DTCM_BASE
        mret
1:      addi    a4, a5, TB_SCRATCH
        mret
