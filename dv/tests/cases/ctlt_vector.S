// ============================================================================
// ctlt_vector.S  Vector issue, full queue waits and faulted clusters
// ============================================================================

        .equ    LP0_START, 0x7C0
        .equ    LP0_END,   0x7C1
        .equ    LP0_COUNT, 0x7C2

// ALU add of length a6 (OPND), MAC copy of length a6
        .macro  alu_add
        .insn   r 0x0b, 0, 2, x2, a6, x0
        .endm
        .macro  mac_copy
        .insn   r 0x2b, 0, 5, x0, a6, x0
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s10, 0
        la      s0, data
        li      a6, 16
        li      a7, 4096
        li      t3, 0

// Configuration writes and operations back to back
        .insn   r 0x0b, 1, 0, x0, a7, x0
        .insn   r 0x0b, 1, 6, x0, a6, x0
        .insn   r 0x0b, 1, 8, x0, a6, x0
        .insn   r 0x2b, 1, 4, x0, a7, x0
        alu_add
        .insn   r 0x0b, 0, 0, x0, a7, a6
        .insn   r 0x0b, 0, 0, x5, a6, a6
        .insn   r 0x0b, 0, 6, x0, a6, a7

// Operands from a load, a product and a branch target
        lw      t1, 0(s0)
        .insn   r 0x0b, 0, 3, x2, t1, x0
        mul     t2, a6, a6
        .insn   r 0x0b, 0, 4, x2, a6, t2
        beq     zero, zero, 1f
        nop
1:      .insn   r 0x0b, 0, 5, x2, a6, t1

// MAC queue full, several waits in a row
        mac_copy
        mac_copy
        mac_copy
        mac_copy
        mac_copy
        mac_copy
        mac_copy
        addi    t3, t3, 1

// Butterfly stages above 4 are legal, a shift above 4 is not
        li      t4, 7
        .insn   r 0x2b, 0, 4, x0, a6, t4
        .insn   r 0x2b, 0, 0, x0, a6, t4
        .insn   r 0x2b, 0, 2, x0, a6, t4
        li      t4, 4
        .insn   r 0x2b, 0, 2, x0, a6, t4

// Failing checks
        li      t5, 1
        li      t6, 4097
        .insn   r 0x0b, 0, 2, x2, t5, x0
        .insn   r 0x0b, 0, 2, x2, t6, x0
        .insn   r 0x0b, 0, 2, x2, zero, x0
        .insn   r 0x0b, 0, 0, x2, a6, x0
        .insn   r 0x0b, 0, 2, x6, a6, x0
        .insn   r 0x0b, 0, 1, x1, a6, x0
        .insn   r 0x0b, 0, 6, x2, a6, x0
        .insn   r 0x0b, 0, 7, x0, a6, x0
        .insn   r 0x0b, 1, 9, x0, a6, x0
        .insn   r 0x0b, 1, 0, x1, a6, x0
        .insn   r 0x0b, 1, 0, x0, a6, x1
        .insn   r 0x0b, 3, 0, x0, a6, x0
        .insn   r 0x2b, 1, 7, x0, a6, x0
        .insn   r 0x2b, 0, 7, x0, a6, x0
        .insn   r 0x2b, 0, 0, x4, a6, x0
        .insn   r 0x2b, 0, 0, x16, a6, x0
        .insn   r 0x2b, 0, 0, x3, a6, x0
        li      t6, -2
        .insn   r 0x0b, 0, 2, x2, t6, x0

// Code sources from the code generator
        .insn   r 0x0b, 0, 0, x4, a6, x0
        .insn   r 0x0b, 0, 1, x28, a6, x0
        .insn   r 0x0b, 0, 0, x13, a6, x0

// Faulted ALU cluster: in execute, during a wait and in the push cycle
        .globl  vec_fault_plain
vec_fault_plain:
        alu_add
        addi    t3, t3, 1
        nop
        nop
        alu_add
        alu_add
        alu_add
        alu_add
        alu_add
        .globl  vec_fault_wait
vec_fault_wait:
        alu_add
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        alu_add
        alu_add
        alu_add
        alu_add
        alu_add
        .globl  vec_fault_push
vec_fault_push:
        alu_add
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop

// Pushes from a hardware loop
        la      t0, 2f
        csrw    LP0_START, t0
        csrw    LP0_END, t0
        li      t0, 6
        csrw    LP0_COUNT, t0
        nop
        nop
2:      mac_copy
        csrr    t1, LP0_COUNT
        j       mbp_pass

handler:
        csrr    a0, mcause
        csrr    a1, mepc
        csrr    a2, mtval
        addi    s10, s10, 1
        addi    a1, a1, 4
        csrw    mepc, a1
        mret

        .data
        .align  2
data:
        .word   0x00000040
