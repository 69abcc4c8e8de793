# ============================================================================
# ctl_trap.S  Exceptions, their causes, values, timing and MRET
# ============================================================================

#include "ctl_macros.inc"

# The handler records mcause in s3, mepc in s4, mtval in s5, counts in s6
# and reads mcycle into tp first. It resumes at s10 when that is nonzero,
# otherwise after the trapping instruction.
        .macro  EXPECT_TRAP label, cause, value, code
        EXPECT  s3, \cause, \code
        la      t4, \label
        EXPECT_EQ s4, t4, \code
        EXPECT  s5, \value, \code
        .endm

        .macro  EXPECT_CAUSE label, cause, code
        EXPECT  s3, \cause, \code
        la      t4, \label
        EXPECT_EQ s4, t4, \code
        .endm

        .macro  EXPECT_TRAP_AT label, cause, code
        EXPECT  s3, \cause, \code
        la      t4, \label
        EXPECT_EQ s4, t4, \code
        EXPECT_EQ s5, t4, \code
        .endm

        .text
        .globl  main
main:
        li      a5, TB_BASE
        la      a1, trap_entry
        csrw    mtvec, a1
        li      s6, 0
        li      s10, 0

# ============================================================================
# Environment calls and breakpoints, with the handler timing
# ============================================================================
        csrr    t0, mcycle
1:      ecall
        EXPECT_TRAP 1b, 11, 0, 1
        sub     t1, tp, t0
        EXPECT  t1, 5, 2

        csrr    t0, mcycle
1:      ebreak
        EXPECT_TRAP_AT 1b, 3, 3
        sub     t1, tp, t0
        EXPECT  t1, 5, 4

# ============================================================================
# Illegal instructions
# ============================================================================
1:      .word   0xFFFFFFFF
        EXPECT_TRAP 1b, 2, 0xFFFFFFFF, 10
1:      .word   0x00000000
        EXPECT_TRAP 1b, 2, 0, 11
1:      .insn   r 0x33, 0, 0x21, a1, a2, a3
        EXPECT_TRAP 1b, 2, 0x42D605B3, 12
1:      .insn   i 0x13, 1, a1, a2, 0x400
        EXPECT_TRAP 1b, 2, 0x40061593, 13
1:      .insn   i 0x03, 3, a1, 0(a2)
        EXPECT_TRAP 1b, 2, 0x00063583, 14
1:      .insn   s 0x23, 4, a1, 0(a2)
        EXPECT_TRAP 1b, 2, 0x00B64023, 15
1:      .word   0x00C5A463
        EXPECT_TRAP 1b, 2, 0x00C5A463, 16
1:      .insn   i 0x67, 1, a1, 0(a2)
        EXPECT_TRAP 1b, 2, 0x000615E7, 17
1:      .word   0x0000100F
        EXPECT_TRAP 1b, 2, 0x0000100F, 18
1:      .word   0x30200033
        EXPECT_TRAP 1b, 2, 0x30200033, 19
1:      .word   0x00200073
        EXPECT_TRAP 1b, 2, 0x00200073, 20

        # An illegal instruction writes no register
        li      a1, 0x77
1:      .insn   r 0x33, 7, 0x7F, a1, a2, a3
        EXPECT  a1, 0x77, 21

# ============================================================================
# Misaligned and faulting data accesses
# ============================================================================
        li      s0, DTCM_BASE + 0x100
1:      lw      a1, 1(s0)
        EXPECT_TRAP 1b, 4, DTCM_BASE + 0x101, 30
1:      lh      a1, 3(s0)
        EXPECT_TRAP 1b, 4, DTCM_BASE + 0x103, 31
1:      lhu     a1, 1(s0)
        EXPECT_TRAP 1b, 4, DTCM_BASE + 0x101, 32
1:      sw      a1, 2(s0)
        EXPECT_TRAP 1b, 6, DTCM_BASE + 0x102, 33
1:      sh      a1, 5(s0)
        EXPECT_TRAP 1b, 6, DTCM_BASE + 0x105, 34

        # A misaligned register access is misaligned, not a fault
        li      s1, REG_BASE
1:      lw      a1, 2(s1)
        EXPECT_TRAP 1b, 4, REG_BASE + 2, 35

        li      a2, 0x100
1:      lw      a1, 0(a2)
        EXPECT_TRAP 1b, 5, 0x100, 40
1:      sw      a1, 0(a2)
        EXPECT_TRAP 1b, 7, 0x100, 41
        li      a2, 0x12000
1:      lw      a1, 0(a2)
        EXPECT_TRAP 1b, 5, 0x12000, 42
        li      a2, 0x30000
1:      sb      a1, 0(a2)
        EXPECT_TRAP 1b, 7, 0x30000, 43
        li      a2, 0x80020000
1:      lw      a1, 0(a2)
        EXPECT_TRAP 1b, 5, 0x80020000, 44
1:      lb      a1, 0(s1)
        EXPECT_TRAP 1b, 5, REG_BASE, 45
1:      sh      a1, 2(s1)
        EXPECT_TRAP 1b, 7, REG_BASE + 2, 46
1:      lhu     a1, 4(s1)
        EXPECT_TRAP 1b, 5, REG_BASE + 4, 47

        # Refused by the register bus in MEM
1:      lw      a1, 0x10(s1)
        EXPECT_TRAP 1b, 5, REG_BASE + 0x10, 50
1:      sw      a1, 8(s1)
        EXPECT_TRAP 1b, 7, REG_BASE + 8, 51
        li      a2, 0x29000
1:      lw      a1, 0(a2)
        EXPECT_TRAP 1b, 5, 0x29000, 52

        # A faulting load writes no register
        li      a1, 0x99
        lw      a1, 0x10(s1)
        EXPECT  a1, 0x99, 53

        # A refused store traps 3 cycles before the handler is in EX
        csrr    t0, mcycle
1:      sw      a1, 8(s1)
        EXPECT_TRAP 1b, 7, REG_BASE + 8, 54
        sub     t1, tp, t0
        EXPECT  t1, 5, 55

        # The instruction behind a refused store has no effect, so the
        # handler resumes past it
        li      a2, 0x31
        csrw    mscratch, a2
        li      a3, 0x32
        la      s10, 1f
        sw      a1, 8(s1)
        csrw    mscratch, a3
1:      csrr    a4, mscratch
        EXPECT  a4, 0x31, 56
        TB_READ a6, TB_ALU_PUSHES
        li      a3, 64
        la      s10, 1f
        sw      a1, 8(s1)
        .insn   r 0x0b, 0, 2, x2, a3, x0
1:      TB_READ a7, TB_ALU_PUSHES
        EXPECT_EQ a6, a7, 57
        li      a4, 0x66
        la      s10, 1f
        sw      a1, 8(s1)
        addi    a4, a4, 1
1:      EXPECT  a4, 0x66, 58

# ============================================================================
# Misaligned and faulting instruction fetches
# ============================================================================
        la      a2, 2f
        addi    a2, a2, 2
1:      jalr    a3, 0(a2)
        EXPECT_CAUSE 1b, 0, 60
        EXPECT_EQ s5, a2, 61
        j       3f
2:      j       fetch_fail
3:
        # The misaligned jump writes no link register
        li      a3, 0x44
        la      a2, 2f + 2
1:      jal     a3, 2f + 2
        EXPECT_CAUSE 1b, 0, 62
        EXPECT_EQ s5, a2, 62
        EXPECT  a3, 0x44, 63
        j       3f
2:      j       fetch_fail
        j       fetch_fail
3:
        # A misaligned branch target traps only when taken (beq and bne x0, x0, .+6)
1:      .word   0x00000363
        EXPECT_CAUSE 1b, 0, 64
        la      t4, 1b + 6
        EXPECT_EQ s5, t4, 64
        .word   0x00001363
        nop

        la      s10, 1f
        li      a2, 0x20000
        jalr    x0, 0(a2)
        j       fetch_fail
1:      EXPECT  s3, 1, 65
        EXPECT  s4, 0x20000, 66
        EXPECT  s5, 0x20000, 67


# ============================================================================
# MRET and the interrupt enable stack
# ============================================================================
        csrsi   mstatus, 8
        ecall
        EXPECT  s9, 0x1880, 70
        csrr    a1, mstatus
        EXPECT  a1, 0x1888, 71
        csrci   mstatus, 8
        ecall
        EXPECT  s9, 0x1800, 72
        csrr    a1, mstatus
        EXPECT  a1, 0x1880, 73

        # MRET takes two cycles, as a taken branch does
        la      a1, 1f
        csrw    mepc, a1
        csrr    t0, mcycle
        mret
        j       fetch_fail
1:      csrr    t1, mcycle
        sub     t1, t1, t0
        EXPECT  t1, 4, 74

        EXPECT  s6, 42, 75
        li      a0, 1
        ret

fetch_fail:
        li      a0, 99
        j       mbp_exit

# ============================================================================
# Trap handler
# ============================================================================
        .balign 4
trap_entry:
        csrr    tp, mcycle
        csrr    s3, mcause
        csrr    s4, mepc
        csrr    s5, mtval
        csrr    s9, mstatus
        addi    s6, s6, 1
        beqz    s10, 1f
        csrw    mepc, s10
        li      s10, 0
        mret
1:      addi    t4, s4, 4
        csrw    mepc, t4
        mret
