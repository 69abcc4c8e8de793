// ============================================================================
// ctlt_loaduse.S  Load-use timing on DTCM and registers
// ============================================================================

        .equ    GLB_ID_ADDR,        0x00020000
        .equ    VSEQ_RETIRED_ADDR,  0x0002400C
        .equ    MBX_H2C_MSG0_ADDR,  0x00028000

        .data
        .align  2
table:
        .word   0x80000001, 0x00000004, 0x12345678, 0xFFFFFF80
pointer:
        .word   0
scratch:
        .word   0, 0, 0, 0

        .text
        .globl  main
main:
        la      s0, table
        li      s1, GLB_ID_ADDR

// Use in the next instruction, by rs1 and by rs2
        lw      t0, 0(s0)
        addi    t1, t0, 1
        lw      t2, 4(s0)
        add     t3, t1, t2
        lw      t4, 8(s0)
        sub     t5, t3, t4

// Use two instructions later, no stall
        lw      t0, 4(s0)
        nop
        add     t1, t0, t0

// Every width
        lb      t0, 12(s0)
        addi    t0, t0, 1
        lbu     t1, 12(s0)
        addi    t1, t1, 1
        lh      t2, 10(s0)
        addi    t2, t2, 1
        lhu     t3, 10(s0)
        addi    t3, t3, 1

// Load into x0 and a load whose result is not read
        lw      zero, 0(s0)
        addi    t0, zero, 3
        lw      t1, 0(s0)
        addi    t2, t0, 1

// Chain of dependent loads
        la      t0, table
        sw      t0, 16(s0)
        lw      t1, 16(s0)
        lw      t2, 4(t1)
        lw      t3, 0(t1)
        add     t4, t2, t3

// Store of loaded data, store through a loaded address
        lw      t0, 8(s0)
        sw      t0, 20(s0)
        lw      t1, 16(s0)
        sw      s0, 24(t1)
        lw      t2, 20(s0)
        lw      t3, 24(s0)

// Fields that are not source registers
        lw      t1, 0(s0)
        lui     t2, 0x30
        lw      t1, 0(s0)
        auipc   t2, 0x30
        lw      t1, 0(s0)
        jal     t2, 1f
1:      lw      t1, 0(s0)
        csrrwi  t2, mscratch, 6

// Register loads
        lw      t0, 0(s1)
        addi    t0, t0, 1
        li      s2, VSEQ_RETIRED_ADDR
        lw      t1, 0(s2)
        add     t2, t1, t1
        lw      t3, 0(s2)
        nop
        add     t4, t3, t3
        li      s3, MBX_H2C_MSG0_ADDR
        lw      t5, 0(s3)
        lw      t6, 4(s3)
        add     t5, t5, t6

// Load feeding a branch, a jump and a CSR write
        lw      t0, 4(s0)
        bne     t0, zero, 2f
        li      a0, 2
        j       mbp_exit
2:      la      t1, 3f
        sw      t1, 16(s0)
        lw      t2, 16(s0)
        jalr    zero, 0(t2)
        li      a0, 3
        j       mbp_exit
3:      lw      t3, 8(s0)
        csrw    mscratch, t3
        csrr    t4, mscratch

// Branch and JALR one instruction after the load, and a younger write that hides the load
        lw      t0, 4(s0)
        addi    t1, zero, 1
        beq     t0, zero, 4f
        lw      t0, 0(s0)
        addi    t0, zero, 0
        bne     t0, zero, 4f
        la      t1, 5f
        sw      t1, 16(s0)
        la      t1, 6f
        sw      t1, 20(s0)
        lw      t2, 16(s0)
        nop
        jalr    zero, 0(t2)
4:      li      a0, 4
        j       mbp_exit
5:      lw      t3, 20(s0)
        jalr    zero, -4(t3)
        li      a0, 5
        j       mbp_exit
        nop
6:      addi    t3, t3, 1

// Load-use on both sides of a multiply and a divide
        lw      t0, 4(s0)
        mul     t1, t0, t0
        add     t2, t1, t0
        lw      t3, 4(s0)
        divu    t4, t3, t0
        add     t5, t4, t3
        j       mbp_pass
