// ============================================================================
// ctlt_regload.S  Register-load penalty against its neighbours
// ============================================================================

        .equ    GLB_ID_ADDR,       0x00020000
        .equ    GLB_HOLE_ADDR,     0x00020014
        .equ    MBX_H2C_MSG0_ADDR, 0x00028000
        .equ    LP0_START,         0x7C0
        .equ    LP0_END,           0x7C1
        .equ    LP0_COUNT,         0x7C2
        .equ    MIE_MEIE,          0x00000800

// Reads of the mailbox words: MSG0 a sequence, MSG1 a DTCM pointer,
// MSG2 a vector length, MSG3 a length above the maximum
        .equ    MSG0, 0x0
        .equ    MSG1, 0x4
        .equ    MSG2, 0x8
        .equ    MSG3, 0xC

        .macro  loop0 start, end, count
        la      t0, \start
        csrw    LP0_START, t0
        la      t0, \end
        csrw    LP0_END, t0
        li      t0, \count
        csrw    LP0_COUNT, t0
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        csrsi   mstatus, 8
        la      s0, data
        li      s1, GLB_ID_ADDR
        li      s2, MBX_H2C_MSG0_ADDR
        li      s9, MIE_MEIE
        li      s10, 0
        li      a4, 5
        li      a6, 16
        li      a7, 4096

// Use in the next instruction, by rs1 and by rs2
        lw      t0, 0(s1)
        addi    t1, t0, 1
        lw      t2, MSG0(s2)
        add     t3, a4, t2

// One and two instructions between
        lw      t0, 0(s1)
        nop
        addi    t1, t0, 1
        lw      t0, MSG0(s2)
        addi    t4, a4, 1
        addi    t5, a4, 2
        addi    t1, t0, 1

// Mixed with DTCM loads and a second register load
        lw      t0, 0(s1)
        lw      t1, 0(s0)
        add     t2, t0, t1
        lw      t1, 4(s0)
        lw      t0, MSG0(s2)
        add     t2, t1, t0
        lw      t0, 0(s1)
        lw      t1, MSG0(s2)
        add     t2, t0, t1
        lw      t1, 0(s1)
        addi    t4, a4, 3
        lw      t0, 4(s0)
        add     t2, t0, t1

// Destination x0, and a destination that is not read
        lw      zero, 0(s1)
        addi    t0, zero, 1
        add     t1, zero, zero
        lw      t0, 0(s1)
        addi    t1, a4, 1
        addi    t2, t1, 1
        lw      t0, MSG0(s2)
        addi    t0, a4, 1
        addi    t1, t0, 1
        lw      t0, MSG0(s2)
        lw      t0, 0(s0)
        addi    t1, t0, 1
        lw      t0, 0(s1)
        nop
        csrrwi  t1, mscratch, 5

// Multiply and divide
        lw      t0, MSG0(s2)
        mul     t1, a4, a4
        add     t2, t0, t1
        lw      t0, MSG0(s2)
        mul     t1, t0, a4
        add     t2, t1, t0
        lw      t0, MSG0(s2)
        divu    t1, t0, a4
        add     t2, t1, t0

// Store data and store address
        lw      t0, 0(s1)
        sw      t0, 8(s0)
        lw      t1, 8(s0)
        lw      t0, MSG1(s2)
        sw      a4, 12(t0)
        lw      t1, 12(s0)
        lw      t0, MSG0(s2)
        sw      t0, 0x14(s2)
        lw      t1, 0x14(s2)
        addi    t1, t1, 1

// Register load address from a register load
        lw      t0, MSG1(s2)
        lw      t1, 0(t0)
        lw      t0, MSG1(s2)
        lw      t1, 4(s0)
        lw      t2, 8(t0)

// Branch, CSR write and counters
        lw      t0, MSG0(s2)
        bne     t0, zero, 1f
        addi    t1, t1, 1
1:      lw      t0, 0(s1)
        beq     t0, zero, 2f
        addi    t1, t1, 1
2:      lw      t0, 0(s1)
        csrw    mscratch, t0
        csrr    t1, mscratch
        csrr    t3, mcycle
        lw      t0, 0(s1)
        addi    t1, t0, 1
        csrr    t4, mcycle
        csrr    t3, minstret
        lw      t0, 0(s1)
        addi    t1, t0, 1
        csrr    t4, minstret
        lw      t0, 0(s1)
        csrr    t4, mcycle
        csrr    t5, minstret

// Load at the loop end used at the start, and load and use inside the body
        loop0   a_start, a_end, 3
        li      t0, 0
        li      t3, 0
a_start:
        add     t3, t3, t0
a_end:  lw      t0, MSG0(s2)

        loop0   b_start, b_end, 3
        nop
        nop
b_start:
        lw      t0, MSG0(s2)
b_end:  add     t3, t3, t0

        loop0   c_start, c_end, 2
        nop
        nop
c_start:
        lw      t0, MSG0(s2)
        nop
c_end:  add     t3, t3, t0

// Vector pushes with a loaded length and a loaded operand
        lw      t1, MSG2(s2)
        .insn   r 0x0b, 0, 2, x2, t1, x0
        lw      t2, MSG2(s2)
        .insn   r 0x0b, 0, 4, x2, a6, t2
        lw      t1, MSG2(s2)
        nop
        .insn   r 0x0b, 0, 2, x2, t1, x0

// Illegal users: a length found bad in execute, and encodings found in decode
        lw      t1, MSG3(s2)
        .insn   r 0x0b, 0, 2, x2, t1, x0
        lw      t0, 0(s1)
        .insn   r 0x33, 0, 0x7F, t1, t0, t0
        lw      t0, 0(s1)
        .insn   r 0x0b, 3, 0, x0, t0, x0
        lw      t0, 0(s1)
        csrrw   t1, 0x7C3, t0

// Traps of the load itself: refused in memory, and a byte access in execute
        li      s3, GLB_HOLE_ADDR
        lw      t0, 0(s3)
        addi    t1, t0, 1
        lb      t0, 0(s1)
        addi    t1, t0, 1

// Interrupts due in the stall, on the load and after the use
        csrw    mie, s9
        nop
        nop
        .globl  irq_stall
irq_stall:
        lw      t0, 0(s1)
        addi    t1, t0, 1
        addi    t2, t1, 1
        nop
        nop
        nop
        csrw    mie, s9
        nop
        nop
        .globl  irq_load
irq_load:
        lw      t0, MSG0(s2)
        addi    t1, t0, 1
        addi    t2, t1, 1
        nop
        nop
        nop
        csrw    mie, s9
        nop
        nop
        .globl  irq_between
irq_between:
        lw      t0, MSG0(s2)
        addi    t4, a4, 1
        addi    t1, t0, 1
        nop
        nop
        nop
        csrw    mie, s9
        nop
        nop
        .globl  irq_hidden
irq_hidden:
        lw      t0, MSG0(s2)
        addi    t0, a4, 1
        addi    t1, t0, 1
        nop
        nop
        nop
        csrw    mie, zero

        lw      t0, 0(s1)
        j       mbp_pass

handler:
        csrr    a0, mcause
        csrr    a1, mepc
        csrr    a2, mtval
        addi    s10, s10, 1
        bltz    a0, 3f
        addi    a1, a1, 4
        csrw    mepc, a1
        mret
3:      csrw    mie, zero
        mret

        .data
        .align  2
data:
        .word   0x00000011, 0x00000022, 0x00000000, 0x00000000
        .word   0x00000000, 0x00000000, 0x00000000, 0x00000000
