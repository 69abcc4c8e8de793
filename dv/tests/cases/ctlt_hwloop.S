// ============================================================================
// ctlt_hwloop.S  Hardware loop redirects, nesting, branches and traps
// ============================================================================

        .equ    LP0_START, 0x7C0
        .equ    LP0_END,   0x7C1
        .equ    LP0_COUNT, 0x7C2
        .equ    LP1_START, 0x7C4
        .equ    LP1_END,   0x7C5
        .equ    LP1_COUNT, 0x7C6
        .equ    UNMAPPED,  0x00012000

        .macro  loop0 start, end, count
        la      t0, \start
        csrw    LP0_START, t0
        la      t0, \end
        csrw    LP0_END, t0
        li      t0, \count
        csrw    LP0_COUNT, t0
        .endm

        .macro  loop1 start, end, count
        la      t0, \start
        csrw    LP1_START, t0
        la      t0, \end
        csrw    LP1_END, t0
        li      t0, \count
        csrw    LP1_COUNT, t0
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        la      s0, data
        li      s1, 0
        li      t2, 0

// One instruction body
        loop0   a_start, a_start, 5
        nop
        nop
a_start:
        addi    s1, s1, 1
        csrr    t1, LP0_COUNT

// Two instruction body
        loop0   b_start, b_end, 3
        nop
        nop
b_start:
        addi    s1, s1, 1
b_end:  addi    s1, s1, 2

// Load at the end, used at the start
        loop0   c_start, c_end, 4
        nop
        nop
c_start:
        add     s1, s1, t2
        csrr    t3, LP0_COUNT
c_end:  lw      t2, 0(s0)

// Product at the end, divide in the body
        loop0   d_start, d_end, 3
        li      t2, 3
        nop
d_start:
        add     s1, s1, t2
        div     t4, s1, t2
d_end:  mul     t2, t2, t4

// Nested loops with their own ends
        loop1   e_outer, e_outer_end, 3
        nop
        nop
e_outer:
        loop0   e_inner, e_inner, 4
        nop
        nop
e_inner:
        addi    s1, s1, 1
e_outer_end:
        addi    s1, s1, 16

// Nested loops on one end
        loop1   f_outer, f_end, 2
        nop
        nop
f_outer:
        loop0   f_inner, f_end, 3
        nop
        nop
f_inner:
        addi    s1, s1, 1
f_end:  addi    s1, s1, 2

// Branch at the end, not taken then taken
        loop0   g_start, g_end, 10
        li      t5, 0
        li      t6, 4
g_start:
        addi    t5, t5, 1
g_end:  beq     t5, t6, g_out
        nop
g_out:  csrr    t1, LP0_COUNT
        csrw    LP0_COUNT, zero

// Jump at the end
        loop0   h_start, h_end, 6
        li      t5, 0
        nop
h_start:
        addi    t5, t5, 1
        bne     t5, t6, h_end
        csrw    LP0_COUNT, zero
        j       h_out
h_end:  j       h_start
h_out:  csrr    t1, LP0_COUNT

// Load fault at the end, retried after the handler
        li      s2, UNMAPPED
        loop0   i_start, i_end, 3
        nop
        nop
i_start:
        addi    s1, s1, 1
i_end:  lw      t2, 0(s2)
        csrr    t1, LP0_COUNT

// ECALL at the end, which the handler skips, so the loop is left
        loop0   j_start, j_end, 4
        nop
        nop
j_start:
        addi    s1, s1, 1
j_end:  ecall
        csrr    t1, LP0_COUNT
        csrw    LP0_COUNT, zero
        j       mbp_pass

handler:
        csrr    a0, mcause
        li      a1, 11
        beq     a0, a1, 1f
        mv      s2, s0
        mret
1:      csrr    a2, mepc
        addi    a2, a2, 4
        csrw    mepc, a2
        mret

        .data
        .align  2
data:
        .word   0x00000005
