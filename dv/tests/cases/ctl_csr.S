# ============================================================================
# ctl_csr.S  Every CSR, its access rules and the counter semantics
# ============================================================================

#include "ctl_macros.inc"

# Expects an illegal-instruction trap from the instruction that follows
        .macro  EXPECT_ILLEGAL code
        addi    s7, s6, 1
        la      s8, .Lillegal\@
.Lillegal\@:
        .endm

        .macro  CHECK_ILLEGAL code
        EXPECT_EQ s6, s7, \code
        EXPECT_EQ s4, s8, \code
        EXPECT  s3, 2, \code
        .endm

        .text
        .globl  main
main:
        li      a5, TB_BASE
        la      a1, trap_entry
        csrw    mtvec, a1
        li      s6, 0

# ============================================================================
# Constant registers
# ============================================================================
        csrr    a1, misa
        EXPECT  a1, 0x40001100, 1
        csrr    a1, mvendorid
        EXPECT  a1, 0, 2
        csrr    a1, marchid
        EXPECT  a1, 0, 3
        csrr    a1, mimpid
        EXPECT  a1, 0, 4
        csrr    a1, mhartid
        EXPECT  a1, 0, 5

        # Reads through csrrs and csrrsi with zero sources are legal
        csrrs   a1, misa, x0
        EXPECT  a1, 0x40001100, 6
        csrrsi  a1, mip, 0
        EXPECT  a1, 0, 7

# ============================================================================
# Read and write masks
# ============================================================================
        li      a2, -1
        csrw    mstatus, a2
        csrr    a1, mstatus
        EXPECT  a1, 0x1888, 10
        csrw    mstatus, x0
        csrr    a1, mstatus
        EXPECT  a1, 0x1800, 11

        csrw    mie, a2
        csrr    a1, mie
        EXPECT  a1, 0x30800, 12
        csrw    mie, x0

        csrr    a3, mtvec
        csrw    mtvec, a2
        csrr    a1, mtvec
        EXPECT  a1, 0xFFFFFFFC, 13
        csrw    mtvec, a3

        li      a4, 0x12345677
        csrw    mepc, a4
        csrr    a1, mepc
        EXPECT  a1, 0x12345674, 14

        csrw    mscratch, a2
        csrr    a1, mscratch
        EXPECT  a1, 0xFFFFFFFF, 15
        csrw    mcause, a2
        csrr    a1, mcause
        EXPECT  a1, 0xFFFFFFFF, 16
        csrw    mtval, a4
        csrr    a1, mtval
        EXPECT  a1, 0x12345677, 17

# ============================================================================
# Set, clear and swap forms
# ============================================================================
        li      a1, 0x00F0
        csrw    mscratch, a1
        li      a2, 0x0F0F
        csrrs   a3, mscratch, a2
        EXPECT  a3, 0x00F0, 20
        csrr    a3, mscratch
        EXPECT  a3, 0x0FFF, 21
        csrrc   a3, mscratch, a1
        EXPECT  a3, 0x0FFF, 22
        csrr    a3, mscratch
        EXPECT  a3, 0x0F0F, 23
        csrrw   a3, mscratch, a1
        EXPECT  a3, 0x0F0F, 24
        csrrwi  a3, mscratch, 0x15
        EXPECT  a3, 0x00F0, 25
        csrrsi  a3, mscratch, 0x0A
        EXPECT  a3, 0x0015, 26
        csrrci  a3, mscratch, 0x01
        EXPECT  a3, 0x001F, 27
        csrr    a3, mscratch
        EXPECT  a3, 0x001E, 28

        # rd = x0 still writes
        csrrw   x0, mscratch, a2
        csrr    a3, mscratch
        EXPECT  a3, 0x0F0F, 29

# ============================================================================
# Interrupt pending bits
# ============================================================================
        TB_WRITE TB_IRQ_EXT, 1
        nop
        csrr    a1, mip
        EXPECT  a1, 0x800, 30
        TB_WRITE TB_IRQ_EXT, 0
        TB_WRITE TB_ALU_FAULT, 2
        nop
        nop
        csrr    a1, mip
        EXPECT  a1, 0x10000, 31
        TB_WRITE TB_MAC_FAULT, 2
        nop
        nop
        csrr    a1, mip
        EXPECT  a1, 0x30000, 32
        TB_WRITE TB_ALU_FAULT, 0
        TB_WRITE TB_MAC_FAULT, 0
        nop
        csrr    a1, mip
        EXPECT  a1, 0, 33

# ============================================================================
# Illegal accesses
# ============================================================================
        EXPECT_ILLEGAL
        csrw    misa, x0
        CHECK_ILLEGAL 40
        EXPECT_ILLEGAL
        csrrsi  x0, mip, 1
        CHECK_ILLEGAL 41
        EXPECT_ILLEGAL
        csrw    mhartid, a1
        CHECK_ILLEGAL 42
        EXPECT_ILLEGAL
        csrr    a1, 0x7C3
        CHECK_ILLEGAL 43
        EXPECT_ILLEGAL
        csrr    a1, cycle
        CHECK_ILLEGAL 44
        EXPECT_ILLEGAL
        csrr    a1, 0x3A0
        CHECK_ILLEGAL 45
        EXPECT_ILLEGAL
        csrrc   a1, mvendorid, a2
        CHECK_ILLEGAL 46
        # mtval holds the instruction word, csrrc a1, mvendorid, a2
        EXPECT  s5, 0xF11635F3, 47

        # An illegal write leaves the register unchanged
        li      a1, 0x55
        csrw    mscratch, a1
        EXPECT_ILLEGAL
        csrrw   a2, 0x7FF, a1
        CHECK_ILLEGAL 48
        csrr    a2, mscratch
        EXPECT  a2, 0x55, 49

# ============================================================================
# Retired instruction counter
# ============================================================================
        csrr    a1, minstret
        addi    a3, a3, 1
        addi    a3, a3, 1
        csrr    a2, minstret
        sub     a2, a2, a1
        EXPECT  a2, 3, 50

        # The ecall does not retire, the seven handler instructions do
        csrr    a1, minstret
        ecall
        csrr    a2, minstret
        sub     a2, a2, a1
        EXPECT  a2, 8, 51

        # A load and a divide each count once
        li      s0, DTCM_BASE
        csrr    a1, minstret
        lw      a3, 0(s0)
        div     a3, a3, a1
        csrr    a2, minstret
        sub     a2, a2, a1
        EXPECT  a2, 3, 52

        li      a1, 1000
        csrw    minstret, a1
        csrr    a2, minstret
        EXPECT  a2, 1000, 53
        csrw    minstret, a1
        nop
        nop
        csrr    a2, minstret
        EXPECT  a2, 1002, 54

        li      a1, 0xFFFFFFFF
        csrr    a3, minstreth
        csrw    minstret, a1
        nop
        csrr    a2, minstreth
        sub     a2, a2, a3
        EXPECT  a2, 1, 55
        csrr    a2, minstret
        EXPECT  a2, 4, 56

        li      a1, 77
        csrw    minstreth, a1
        csrr    a2, minstreth
        EXPECT  a2, 77, 57

# ============================================================================
# Cycle counter
# ============================================================================
        li      a1, 5000
        csrw    mcycle, a1
        csrr    a2, mcycle
        EXPECT  a2, 5000, 60
        csrw    mcycle, a1
        nop
        nop
        csrr    a2, mcycle
        EXPECT  a2, 5002, 61
        li      a1, 9
        csrw    mcycleh, a1
        csrr    a2, mcycleh
        EXPECT  a2, 9, 62

        # mcycle and the testbench count the same cycles after the write. The
        # register load holds the write 2 cycles, so mcycle ends 3 behind.
        li      a1, 0
        csrw    mcycleh, a1
        TB_READ a2, TB_CYCLE
        csrw    mcycle, a2
        TB_READ a3, TB_CYCLE
        csrr    a4, mcycle
        sub     a4, a4, a3
        EXPECT  a4, -3, 63

# ============================================================================
# Loop registers
# ============================================================================
        li      a1, -1
        csrw    lp0start, a1
        csrw    lp0end, a1
        csrw    lp1start, a1
        csrw    lp1end, a1
        csrr    a2, lp0start
        EXPECT  a2, 0xFFFC, 70
        csrr    a2, lp1end
        EXPECT  a2, 0xFFFC, 71
        csrw    lp1count, x0
        li      a1, 0x12345678
        csrw    lp0end, a1
        csrr    a2, lp0end
        EXPECT  a2, 0x5678, 72
        csrr    a2, lp0count
        EXPECT  a2, 0, 73
        csrr    a2, lp1count
        EXPECT  a2, 0, 74
        csrw    lp0start, x0
        csrw    lp0end, x0
        csrw    lp1start, x0
        csrw    lp1end, x0

        li      a0, 1
        ret

# ============================================================================
# Trap handler: records cause, PC and value, skips the instruction
# ============================================================================
        .balign 4
trap_entry:
        csrr    s3, mcause
        csrr    s4, mepc
        csrr    s5, mtval
        addi    s6, s6, 1
        addi    t4, s4, 4
        csrw    mepc, t4
        mret
