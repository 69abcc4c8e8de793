// ============================================================================
// ctlt_csr.S  CSR read-after-write and counter timing
// ============================================================================

        .text
        .globl  main
main:
// Write then read in the next instruction
        li      t0, 0x12345678
        csrw    mscratch, t0
        csrr    t1, mscratch
        csrrw   t2, mscratch, t1
        csrrs   t3, mscratch, zero
        csrrsi  t4, mscratch, 0x1F
        csrrci  t5, mscratch, 0x0F
        csrrc   t6, mscratch, t0
        csrr    a0, mscratch

// Fields that read back masked
        li      t0, -1
        csrw    mtvec, t0
        csrr    t1, mtvec
        csrw    mepc, t0
        csrr    t2, mepc
        csrw    mie, t0
        csrr    t3, mie
        csrw    mie, zero
        csrw    mcause, t0
        csrr    t4, mcause
        csrw    mtval, t0
        csrr    t5, mtval
        csrr    t6, mstatus
        csrci   mstatus, 8
        csrsi   mstatus, 0
        li      t0, 0x80
        csrs    mstatus, t0
        csrr    a1, mstatus
        csrc    mstatus, t0

// Read-only and identification registers
        csrr    t0, misa
        csrr    t1, mvendorid
        csrr    t2, marchid
        csrr    t3, mimpid
        csrr    t4, mhartid
        csrr    t5, mip
        csrrs   t6, misa, zero
        csrrsi  a2, mip, 0

// Cycle and instruction counters
        csrr    t0, mcycle
        csrr    t1, mcycle
        csrr    t2, minstret
        csrr    t3, minstret
        csrr    t4, mcycleh
        csrr    t5, minstreth
        lw      zero, -4(sp)
        csrr    t6, mcycle
        div     a3, t0, t0
        csrr    a4, mcycle
        csrr    a5, minstret

// Counter writes
        li      t0, 1000
        csrw    mcycle, t0
        csrr    t1, mcycle
        csrr    t2, mcycle
        li      t0, 5000
        csrw    minstret, t0
        csrr    t3, minstret
        csrr    t4, minstret
        li      t0, 3
        csrw    mcycleh, t0
        csrr    t5, mcycleh
        csrw    minstreth, t0
        csrr    t6, minstreth
        li      t0, -4
        csrw    mcycle, t0
        nop
        nop
        nop
        nop
        csrr    a6, mcycle
        csrr    a7, mcycleh
        csrw    mcycleh, zero

// CSR operand from a load and a product
        la      s0, value
        lw      s1, 0(s0)
        csrw    mscratch, s1
        csrr    s2, mscratch
        mul     s3, s1, s1
        csrw    mscratch, s3
        csrr    s4, mscratch

// Loop CSRs read back
        li      t0, 0x400
        csrw    0x7C0, t0
        li      t0, 0x404
        csrw    0x7C1, t0
        csrw    0x7C2, zero
        csrr    t1, 0x7C0
        csrr    t2, 0x7C1
        csrr    t3, 0x7C2
        csrw    0x7C4, t0
        csrw    0x7C5, t0
        csrw    0x7C6, zero
        csrr    t4, 0x7C4
        csrr    t5, 0x7C5
        csrr    t6, 0x7C6
        j       mbp_pass

        .data
        .align  2
value:
        .word   0x00000123
