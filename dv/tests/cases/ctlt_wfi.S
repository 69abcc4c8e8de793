// ============================================================================
// ctlt_wfi.S  WFI, job starts on time and late, interrupts around jobs
// ============================================================================

        .equ    MIE_ALU_FAULT, 0x00010000
        .equ    MIE_ENABLES,   0x00010800

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      t0, MIE_ENABLES
        csrw    mie, t0
        csrsi   mstatus, 8
        li      s10, 0
        li      s11, 0

        .globl  idle
idle:
        wfi
        j       idle

        .globl  job_a
job_a:
        addi    s11, s11, 1
        j       idle

        .globl  job_b
job_b:
        addi    s11, s11, 2
        j       idle

        .globl  job_c
job_c:
        addi    s11, s11, 3
        li      t0, 12
1:      addi    t0, t0, -1
        bnez    t0, 1b
        j       idle

        .globl  job_d
job_d:
        addi    s11, s11, 4
        nop
        nop
        nop
        nop
        nop
        nop
        j       idle

        .globl  job_e
job_e:
        csrr    t1, mcycle
        addi    s11, s11, 5
        li      t0, 6
2:      addi    t0, t0, -1
        bnez    t0, 2b
        j       idle

        .globl  job_f
job_f:
        addi    s11, s11, 6
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        j       idle

        .globl  job_g
job_g:
        csrr    t1, mcycle
        addi    s11, s11, 7
        j       idle

        .globl  job_h
job_h:
        csrr    t1, mcycle
        addi    s11, s11, 8
        j       idle

        .globl  job_z
job_z:
        csrr    t1, mcycle
        addi    s11, s11, 9

// With mstatus.MIE clear the external interrupt ends the wait without a trap
        csrci   mstatus, 8
        wfi
        csrr    t2, mcycle
        j       mbp_pass

// A fault level stays up, so its enable is cleared; external pulses end by themselves
handler:
        csrr    a0, mcause
        csrr    a1, mepc
        addi    s10, s10, 1
        li      a2, 0x80000010
        bne     a0, a2, 3f
        li      a3, MIE_ALU_FAULT
        csrc    mie, a3
3:      mret
