# ============================================================================
# ctl_priv.S  Machine-mode CSRs, traps and MRET for the ISA reference
# ============================================================================

# Every step behaves the same on the controller and on a generic machine-mode
# hart, so the commit log is compared with the ISA reference. Counters, the
# platform's own CSRs and the register region are left to ctl_csr and ctl_trap.

#include "ctl_macros.inc"

        .equ    UNMAPPED,       0x00012000
        .equ    MSTATUS_MIE,    0x00000008
        .equ    MSTATUS_MPIE,   0x00000080
        .equ    MSTATUS_MPP,    0x00001800
        .equ    MISA_VALUE,     0x40001100
        .equ    MIE_MEIE,       0x00000800

# The handler records mcause in s3, mepc in s4, mtval in s5 and mstatus in
# s9, counts traps in s6 and resumes at s10 when that is nonzero, otherwise
# after the trapping instruction.
        .macro  EXPECT_TRAP label, cause, value, code
        EXPECT  s3, \cause, \code
        la      t4, \label
        EXPECT_EQ s4, t4, \code
        EXPECT  s5, \value, \code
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
        mv      s0, ra
        la      a1, trap_entry
        csrw    mtvec, a1
        csrr    a2, mtvec
        EXPECT_EQ a1, a2, 1
        li      s6, 0
        li      s10, 0

# ============================================================================
# CSR instructions on mscratch
# ============================================================================
        li      a1, 0x12345678
        csrrw   a2, mscratch, a1
        csrrs   a3, mscratch, zero
        EXPECT  a3, 0x12345678, 2
        li      a1, 0x0000FF00
        csrrs   a3, mscratch, a1
        csrr    a4, mscratch
        EXPECT  a4, 0x1234FF78, 3
        li      a1, 0x00F0000F
        csrrc   a3, mscratch, a1
        csrr    a4, mscratch
        EXPECT  a4, 0x1204FF70, 4
        csrrwi  a3, mscratch, 21
        csrrsi  a3, mscratch, 10
        csrrci  a3, mscratch, 1
        csrr    a4, mscratch
        EXPECT  a4, 30, 5

# Trap CSRs are plain storage outside a trap
        li      a1, 0x0BADF00D
        csrw    mcause, a1
        csrr    a2, mcause
        EXPECT  a2, 0x0BADF00D, 6
        li      a1, 0x00C0FFEE
        csrw    mtval, a1
        csrr    a2, mtval
        EXPECT  a2, 0x00C0FFEE, 7
        li      a1, 0x00000123
        csrw    mepc, a1
        csrr    a2, mepc
        EXPECT  a2, 0x00000120, 8

# ============================================================================
# Read-only and status CSRs
# ============================================================================
        csrr    a2, misa
        EXPECT  a2, MISA_VALUE, 10
        csrr    a2, mvendorid
        EXPECT  a2, 0, 11
        csrr    a2, mimpid
        EXPECT  a2, 0, 12
        csrr    a2, mhartid
        EXPECT  a2, 0, 13
        csrr    a2, mstatus
        EXPECT  a2, MSTATUS_MPP, 14
        csrsi   mstatus, MSTATUS_MIE
        csrr    a2, mstatus
        EXPECT  a2, MSTATUS_MPP | MSTATUS_MIE, 15
        csrci   mstatus, MSTATUS_MIE
        li      a1, MIE_MEIE
        csrw    mie, a1
        csrr    a2, mie
        EXPECT  a2, MIE_MEIE, 16
        csrw    mie, zero

# ============================================================================
# Environment calls and breakpoints
# ============================================================================
1:      ecall
        EXPECT_TRAP 1b, 11, 0, 20
        EXPECT  s9, MSTATUS_MPP, 21

1:      ebreak
        EXPECT_TRAP_AT 1b, 3, 22

# MIE moves to MPIE on the trap and back on MRET
        csrsi   mstatus, MSTATUS_MIE
1:      ecall
        EXPECT_TRAP 1b, 11, 0, 23
        EXPECT  s9, MSTATUS_MPP | MSTATUS_MPIE, 24
        csrr    a2, mstatus
        EXPECT  a2, MSTATUS_MPP | MSTATUS_MIE | MSTATUS_MPIE, 25
        csrci   mstatus, MSTATUS_MIE

# ============================================================================
# Illegal instructions
# ============================================================================
1:      .word   0xFFFFFFFF
        EXPECT_TRAP 1b, 2, 0xFFFFFFFF, 30
1:      .word   0x00000000
        EXPECT_TRAP 1b, 2, 0, 31
1:      csrw    0x7FF, a1
        EXPECT_TRAP 1b, 2, 0x7FF59073, 32

# ============================================================================
# Misaligned and faulting data accesses
# ============================================================================
        li      a1, DTCM_BASE + 0x102
1:      lw      a2, 0(a1)
        EXPECT_TRAP 1b, 4, DTCM_BASE + 0x102, 40
        li      a1, DTCM_BASE + 0x101
1:      lh      a2, 0(a1)
        EXPECT_TRAP 1b, 4, DTCM_BASE + 0x101, 41
        li      a1, DTCM_BASE + 0x106
1:      sw      a2, 0(a1)
        EXPECT_TRAP 1b, 6, DTCM_BASE + 0x106, 42
        li      a1, UNMAPPED
1:      lw      a2, 0(a1)
        EXPECT_TRAP 1b, 5, UNMAPPED, 43
1:      sb      a2, 4(a1)
        EXPECT_TRAP 1b, 7, UNMAPPED + 4, 44

# ============================================================================
# Misaligned jump target, resumed at a label
# ============================================================================
        la      s10, 2f
        la      a1, 3f
1:      jalr    ra, 2(a1)
3:      li      a0, 50
        j       mbp_exit
2:      EXPECT  s3, 0, 51
        la      t4, 1b
        EXPECT_EQ s4, t4, 52
        la      t4, 3b + 2
        EXPECT_EQ s5, t4, 53

        EXPECT  s6, 12, 54
        mv      ra, s0
        li      a0, 1
        ret

# ============================================================================
# Trap handler
# ============================================================================
        .balign 4
trap_entry:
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
