# ============================================================================
# ctl_vec.S  Vector issue: queue entries, checks, full-queue wait and faults
# ============================================================================

#include "ctl_macros.inc"

        .equ    CAUSE_ALU, 0x80000010

# ALU and MAC operations and configuration writes, fields as encoded
        .macro  ALU_OP func, mods, length, operand
        .insn   r 0x0b, 0, \func, x\mods, \length, \operand
        .endm

        .macro  ALU_CFG index, data
        .insn   r 0x0b, 1, \index, x0, \data, x0
        .endm

        .macro  MAC_OP func, mods, length, operand
        .insn   r 0x2b, 0, \func, x\mods, \length, \operand
        .endm

# The handler skips an illegal instruction and counts it in s6
        .macro  EXPECT_ILLEGAL count, code
        EXPECT  s6, \count, \code
        EXPECT  s3, 2, \code
        .endm

        .macro  EXPECT_PUSHES offset, count, code
        TB_READ t4, \offset
        EXPECT  t4, \count, \code
        .endm

        .text
        .globl  main
main:
        li      a5, TB_BASE
        la      a1, trap_entry
        csrw    mtvec, a1
        li      s6, 0
        li      s0, DTCM_BASE + 0x500

# ============================================================================
# Queue entries and push timing
# ============================================================================
        li      a1, 64
        li      a2, 0x80000003
        csrr    t0, mcycle
v_add:  ALU_OP  2, 2, a1, a2
        TB_READ a3, TB_ALU_PUSH_CYCLE
        sub     a3, a3, t0
        EXPECT  a3, 1, 1
        TB_READ a3, TB_ALU_PUSH_DATA
        EXPECT  a3, 64, 2
        TB_READ a3, TB_ALU_PUSH_OPERAND
        EXPECT  a3, 0x80000003, 3
        TB_READ a3, TB_ALU_PUSH_INFO
        la      a4, v_add
        slli    a4, a4, 16
        addi    a4, a4, 0x102
        EXPECT_EQ a3, a4, 4
        EXPECT_PUSHES TB_ALU_PUSHES, 1, 5

        li      a1, 0x12345678
v_cfg:  ALU_CFG 6, a1
        TB_READ a3, TB_ALU_PUSH_DATA
        EXPECT  a3, 0x12345678, 6
        TB_READ a3, TB_ALU_PUSH_INFO
        la      a4, v_cfg
        slli    a4, a4, 16
        li      t4, 0x1006
        add     a4, a4, t4
        EXPECT_EQ a3, a4, 7

        li      a1, 4096
        li      a2, 4
v_mac:  MAC_OP  0, 3, a1, a2
        TB_READ a3, TB_MAC_PUSH_DATA
        EXPECT  a3, 4096, 8
        TB_READ a3, TB_MAC_PUSH_OPERAND
        EXPECT  a3, 4, 9
        TB_READ a3, TB_MAC_PUSH_INFO
        la      a4, v_mac
        slli    a4, a4, 16
        addi    a4, a4, 0x180
        EXPECT_EQ a3, a4, 10
        EXPECT_PUSHES TB_MAC_PUSHES, 1, 11

        # Operands come through forwarding and after a load
        li      a1, 10
        addi    a1, a1, 90
        ALU_OP  0, 0, a1, x0
        TB_READ a3, TB_ALU_PUSH_DATA
        EXPECT  a3, 100, 12
        li      a3, 300
        sw      a3, 0(s0)
        lw      a1, 0(s0)
        ALU_OP  0, 1, a1, a1
        TB_READ a3, TB_ALU_PUSH_OPERAND
        EXPECT  a3, 300, 13

        # Every legal form, 16 ALU and 7 MAC entries so far and after
        li      a1, 2
        li      a2, 4096
        li      a3, 9
        li      a4, 7
        ALU_OP  0, 3, a1, x0
        ALU_OP  0, 4, a2, x0
        ALU_OP  0, 8, a2, x0
        ALU_OP  0, 12, a2, x0
        ALU_OP  0, 17, a2, x0
        ALU_OP  1, 0, a2, x0
        ALU_OP  1, 12, a2, x0
        ALU_OP  3, 2, a2, a4
        ALU_OP  4, 2, a2, x0
        ALU_OP  5, 2, a2, x0
        ALU_OP  6, 0, a2, a2
        ALU_CFG 0, a3
        ALU_CFG 7, a3
        ALU_CFG 8, a3
        EXPECT_PUSHES TB_ALU_PUSHES, 18, 14
        MAC_OP  1, 1, a2, a4
        MAC_OP  2, 2, a2, x0
        MAC_OP  3, 0, a2, a4
        MAC_OP  4, 0, a2, a3
        MAC_OP  5, 0, a2, a4
        .insn   r 0x2b, 1, 6, x0, a3, x0
        EXPECT_PUSHES TB_MAC_PUSHES, 7, 15
        EXPECT  s6, 0, 16

# ============================================================================
# Illegal vector instructions
# ============================================================================
        li      a1, 64
        li      a2, 0
        .insn   r 0x0b, 2, 0, x0, a1, a2
        EXPECT_ILLEGAL 1, 20
        .insn   r 0x0b, 1, 0, x1, a1, x0
        EXPECT_ILLEGAL 2, 21
        .insn   r 0x0b, 1, 0, x0, a1, a1
        EXPECT_ILLEGAL 3, 22
        ALU_CFG 9, a1
        EXPECT_ILLEGAL 4, 23
        .insn   r 0x2b, 1, 7, x0, a1, x0
        EXPECT_ILLEGAL 5, 24
        ALU_OP  7, 0, a1, a2
        EXPECT_ILLEGAL 6, 25
        MAC_OP  7, 0, a1, a2
        EXPECT_ILLEGAL 7, 26
        li      a3, 1
        ALU_OP  0, 0, a3, a2
        EXPECT_ILLEGAL 8, 27
        li      a3, 4097
        ALU_OP  0, 0, a3, a2
        EXPECT_ILLEGAL 9, 28
        li      a3, -1
        MAC_OP  0, 0, a3, a2
        EXPECT_ILLEGAL 10, 29
        li      a3, 0x00010040
        ALU_OP  0, 0, a3, a2
        EXPECT_ILLEGAL 11, 30
        li      a3, 0
        ALU_OP  2, 2, a3, a2
        EXPECT_ILLEGAL 12, 31
        ALU_OP  0, 2, a1, a2
        EXPECT_ILLEGAL 13, 32
        ALU_OP  1, 1, a1, a2
        EXPECT_ILLEGAL 14, 33
        ALU_OP  2, 0, a1, a2
        EXPECT_ILLEGAL 15, 34
        ALU_OP  6, 2, a1, a2
        EXPECT_ILLEGAL 16, 35
        ALU_OP  2, 6, a1, a2
        EXPECT_ILLEGAL 17, 36
        ALU_OP  6, 4, a1, a2
        EXPECT_ILLEGAL 18, 37
        li      a3, 5
        MAC_OP  0, 0, a1, a3
        EXPECT_ILLEGAL 19, 38
        li      a3, 0x0F
        MAC_OP  2, 0, a1, a3
        EXPECT_ILLEGAL 20, 39
        MAC_OP  1, 4, a1, a2
        EXPECT_ILLEGAL 21, 40
        MAC_OP  5, 16, a1, a2
        EXPECT_ILLEGAL 22, 41

        # A faulted cluster takes nothing, not even a configuration write
        TB_WRITE TB_MAC_FAULT, 2
        nop
        nop
        MAC_OP  1, 0, a1, a2
        EXPECT_ILLEGAL 23, 42
        .insn   r 0x2b, 1, 0, x0, a1, x0
        EXPECT_ILLEGAL 24, 43
        TB_WRITE TB_MAC_FAULT, 0

        EXPECT_PUSHES TB_ALU_PUSHES, 18, 44
        EXPECT_PUSHES TB_MAC_PUSHES, 7, 45

# ============================================================================
# Full queue: the waiting entry goes in the cycle after a start
# ============================================================================
        TB_WRITE TB_ALU_START_EVERY, 0
        li      a1, 0x55
        ALU_CFG 6, a1
        ALU_CFG 6, a1
        ALU_CFG 6, a1
        ALU_CFG 6, a1
        TB_WRITE TB_ALU_START_EVERY, 25
        csrr    t0, mcycle
        ALU_CFG 6, a1
        csrr    t1, mcycle
        TB_WRITE TB_ALU_START_EVERY, 0
        TB_READ a2, TB_ALU_PUSH_CYCLE
        TB_READ a3, TB_ALU_START_CYCLE
        addi    a3, a3, 1
        EXPECT_EQ a2, a3, 50
        sub     t1, t1, t0
        li      t4, 10
        bltu    t4, t1, 1f
        li      a0, 51
        j       mbp_exit
1:      EXPECT_PUSHES TB_ALU_PUSHES, 23, 52

# ============================================================================
# A fault raised during the wait, and in the push cycle
# ============================================================================
        csrr    t0, mcycle
        TB_WRITE TB_ALU_FAULT, 12
v_wait: ALU_CFG 6, a1
        EXPECT_ILLEGAL 25, 60
        la      t4, v_wait
        EXPECT_EQ s4, t4, 61
        sub     t1, tp, t0
        EXPECT  t1, 19, 62
        EXPECT_PUSHES TB_ALU_PUSHES, 23, 63
        TB_WRITE TB_ALU_FAULT, 0
        TB_WRITE TB_ALU_START_EVERY, 1

        # A push in the cycle the cluster faults is not taken, and the
        # instruction traps in MEM
        csrr    t0, mcycle
        TB_WRITE TB_ALU_FAULT, 2
        ALU_CFG 6, a1
v_drop: ALU_CFG 6, a1
        nop
        EXPECT_ILLEGAL 26, 64
        la      t4, v_drop
        EXPECT_EQ s4, t4, 65
        sub     t1, tp, t0
        EXPECT  t1, 8, 66
        EXPECT_PUSHES TB_ALU_PUSHES, 24, 67
        TB_WRITE TB_ALU_FAULT, 0

# ============================================================================
# With the fault interrupt enabled, the waiting entry takes the interrupt
# ============================================================================
        li      a2, 0x10000
        csrw    mie, a2
        csrsi   mstatus, 8
        TB_WRITE TB_ALU_START_EVERY, 0
        ALU_CFG 6, a1
        ALU_CFG 6, a1
        ALU_CFG 6, a1
        ALU_CFG 6, a1
        TB_WRITE TB_ALU_FAULT, 8
v_irq:  ALU_CFG 6, a1
        EXPECT  s6, 27, 70
        EXPECT  s3, CAUSE_ALU, 71
        la      t4, v_irq
        EXPECT_EQ s4, t4, 72
        EXPECT_PUSHES TB_ALU_PUSHES, 29, 73
        csrci   mstatus, 8

        li      a0, 1
        ret

# ============================================================================
# Trap handler
# ============================================================================
        .balign 4
trap_entry:
        csrr    tp, mcycle
        csrr    s3, mcause
        csrr    s4, mepc
        addi    s6, s6, 1
        li      t4, CAUSE_ALU
        bne     s3, t4, 1f
        sw      zero, TB_ALU_FAULT(a5)
        li      t4, 1
        sw      t4, TB_ALU_START_EVERY(a5)
        mret
1:      addi    t4, s4, 4
        csrw    mepc, t4
        mret
