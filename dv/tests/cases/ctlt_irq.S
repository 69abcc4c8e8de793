// ============================================================================
// ctlt_irq.S  Interrupt timing against the instruction in execute
// ============================================================================

        .equ    LP0_START, 0x7C0
        .equ    LP0_END,   0x7C1
        .equ    LP0_COUNT, 0x7C2
        .equ    MIE_ALL,   0x00030800

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s9, MIE_ALL
        csrw    mie, s9
        csrsi   mstatus, 8
        la      s0, data
        li      s10, 0
        li      a4, 5
        li      a5, 0
        li      t3, 0
        li      t4, 0
        li      t5, 0
        li      t6, 0
        nop
        nop

// Plain instruction
        .globl  irq_plain
irq_plain:
        add     t1, a4, a4
        add     t2, t1, a4
        csrw    mie, s9
        nop

// Bubble of a load-use stall
        lw      t1, 0(s0)
        .globl  irq_bubble
irq_bubble:
        addi    t2, t1, 1
        nop
        csrw    mie, s9
        nop

// Shadow of a taken branch
        .globl  irq_branch
irq_branch:
        beq     zero, zero, 1f
        addi    t3, t3, 1
        addi    t3, t3, 1
1:      addi    t4, t4, 1
        csrw    mie, s9
        nop

// Divide in execute
        .globl  irq_divide
irq_divide:
        div     t5, a4, a4
        addi    t6, t5, 1
        csrw    mie, s9
        nop

// Store and load in execute
        .globl  irq_store
irq_store:
        sw      a4, 4(s0)
        lw      t1, 4(s0)
        csrw    mie, s9
        nop
        .globl  irq_load
irq_load:
        lw      t2, 0(s0)
        addi    t2, t2, 1
        csrw    mie, s9
        nop

// CSR write in execute
        .globl  irq_csr
irq_csr:
        csrw    mscratch, a4
        csrr    t3, mscratch
        csrw    mie, s9
        nop

// Pending while MIE is clear, taken after the enabling write
        csrci   mstatus, 8
        nop
        nop
        nop
        .globl  irq_enable
irq_enable:
        csrsi   mstatus, 8
        addi    t4, t4, 1
        csrw    mie, s9
        nop

// Held while the trigger unit does not allow it
        .globl  irq_allow
irq_allow:
        addi    t5, t5, 1
        addi    t5, t5, 1
        addi    t5, t5, 1
        addi    t5, t5, 1
        addi    t5, t5, 1
        addi    t5, t5, 1
        csrw    mie, s9
        nop

// Fault interrupts and the external interrupt at once
        .globl  irq_priority
irq_priority:
        addi    t6, t6, 1
        addi    t6, t6, 1
        addi    t6, t6, 1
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
        nop
        nop
        csrw    mie, s9
        nop

// Pending through a handler, taken at the MRET target
        .globl  irq_mret
irq_mret:
        ecall
        addi    t1, t1, 1
        csrw    mie, s9
        nop

// Loop end in execute, so the loop goes on after MRET
        la      t0, 2f
        csrw    LP0_START, t0
        la      t0, irq_loop_end
        csrw    LP0_END, t0
        li      t0, 5
        csrw    LP0_COUNT, t0
        nop
        nop
2:      addi    a5, a5, 1
        .globl  irq_loop_end
irq_loop_end:
        addi    a5, a5, 2
        csrr    t1, LP0_COUNT
        csrw    mie, s9
        nop

// Vector instruction waiting on a full queue
        li      a6, 64
        .insn   r 0x2b, 0, 5, x0, a6, x0
        .insn   r 0x2b, 0, 5, x0, a6, x0
        .insn   r 0x2b, 0, 5, x0, a6, x0
        .insn   r 0x2b, 0, 5, x0, a6, x0
        .insn   r 0x2b, 0, 5, x0, a6, x0
        .globl  irq_vector
irq_vector:
        .insn   r 0x2b, 0, 5, x0, a6, x0
        addi    t2, t2, 1
        csrw    mie, s9
        j       mbp_pass

// Interrupts clear their own enable, because the levels are set by the scenario
handler:
        csrr    a0, mcause
        csrr    a1, mepc
        addi    s10, s10, 1
        bltz    a0, 3f
        addi    a1, a1, 4
        csrw    mepc, a1
        mret
3:      li      a3, 1
        sll     a3, a3, a0
        csrc    mie, a3
        mret

        .data
        .align  2
data:
        .word   0x00000007, 0x00000000
