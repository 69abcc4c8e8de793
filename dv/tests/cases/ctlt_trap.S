// ============================================================================
// ctlt_trap.S  Every exception cause and its handler timing
// ============================================================================

        .equ    GLB_ID_ADDR,       0x00020000
        .equ    GLB_CTRL_ADDR,     0x00020008
        .equ    GLB_HOLE_ADDR,     0x00020014
        .equ    XBAR_OWN_CMD_ADDR, 0x00022000
        .equ    PAGE_HOLE_ADDR,    0x00029000
        .equ    DTCM_HOLE_ADDR,    0x00012000
        .equ    UPPER_HOLE_ADDR,   0x00030000
        .equ    OUTSIDE_ADDR,      0x00040000
        .equ    MBX_C2H_MSG1_ADDR, 0x00028014

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s10, 0
        la      s0, data

// Illegal instructions
        .word   0xFFFFFFFF
        .word   0x00000000
        csrr    t1, 0x7C3
        csrw    misa, t1
        csrw    mip, t1
        csrrs   t1, mhartid, s0
        csrrwi  t1, mvendorid, 0
        .word   0x0000100F
        .insn   r 0x0b, 2, 0, x0, x0, x0
        .insn   r 0x2b, 0, 7, x0, x0, x0
        fence
        csrrsi  t1, mip, 0

// Breakpoint and environment call
        ebreak
        ecall

// Misaligned loads and stores
        lw      t1, 2(s0)
        lh      t1, 1(s0)
        lhu     t1, 3(s0)
        sw      t1, 1(s0)
        sh      t1, 3(s0)
        lb      t1, 1(s0)
        sb      t1, 3(s0)

// Load access faults
        lw      t1, 0(zero)
        li      s1, DTCM_HOLE_ADDR
        lw      t1, 0(s1)
        li      s1, UPPER_HOLE_ADDR
        lw      t1, 0(s1)
        li      s1, OUTSIDE_ADDR
        lw      t1, 0(s1)
        li      s1, GLB_ID_ADDR
        lb      t1, 0(s1)
        lhu     t1, 2(s1)
        lw      t1, 0(s1)
        li      s1, GLB_HOLE_ADDR
        lw      t1, 0(s1)
        li      s1, PAGE_HOLE_ADDR
        lw      t1, 0(s1)

// Store access faults
        sw      t1, 0(zero)
        li      s1, GLB_CTRL_ADDR
        lw      t1, 0(s1)
        sw      zero, 0(s1)
        li      s1, XBAR_OWN_CMD_ADDR
        sw      zero, 0(s1)
        li      s1, MBX_C2H_MSG1_ADDR
        sh      t1, 0(s1)
        sw      t1, 0(s1)
        li      s1, DTCM_HOLE_ADDR
        sw      t1, 0(s1)

// Misaligned targets
        .word   0x00000363
        nop
        .word   0x0060006F
        nop
        la      s1, 1f
        jalr    t1, 2(s1)
1:      nop
        jalr    t1, 3(s1)
        nop

// Fetch outside the ITCM
        la      s11, 2f
        li      s1, 0x00010000
        jalr    ra, 0(s1)
2:      la      s11, 3f
        li      s1, 0x00020000
        jr      s1
3:

// Traps next to other hazards
        lw      t2, 0(s0)
        .word   0xFFFFFFFF
        lw      t2, 0(s0)
        lw      t3, 2(t2)
        div     t4, t2, t2
        ecall
        beq     zero, zero, 4f
        nop
4:      ecall
        ecall
        mul     t5, t2, t2
        ebreak
        csrw    mscratch, s10
        ecall
        csrw    mscratch, zero
        csrr    t6, mscratch
        j       mbp_pass

handler:
        csrr    a0, mcause
        csrr    a1, mepc
        csrr    a2, mtval
        addi    s10, s10, 1
        li      a3, 1
        beq     a0, a3, 5f
        addi    a1, a1, 4
        csrw    mepc, a1
        mret
5:      csrw    mepc, s11
        mret

        .data
        .align  2
data:
        .word   0x00010000, 0x00000000
