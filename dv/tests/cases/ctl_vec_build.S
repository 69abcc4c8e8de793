# ============================================================================
# ctl_vec_build.S  Vector checks against the clusters and options built
# ============================================================================

# The testbench reports the build in TB_PRESENT: bit 0 ALU cluster, bit 1
# MAC cluster, bit 2 code generator, bit 3 butterfly.

#include "ctl_macros.inc"

# Runs one instruction and checks that it trapped exactly when legal is 0
        .macro  EXPECT_LEGAL legal, code
        EXPECT_EQ s7, s6, \code
        xori    t4, \legal, 1
        add     s7, s7, t4
        .endm

        .macro  CHECK_TRAPS code
        EXPECT_EQ s7, s6, \code
        .endm

        .text
        .globl  main
main:
        li      a5, TB_BASE
        la      a1, trap_entry
        csrw    mtvec, a1
        li      s6, 0
        li      s7, 0
        TB_READ s1, TB_PRESENT
        andi    s2, s1, 1
        srli    s3, s1, 1
        andi    s3, s3, 1
        srli    s4, s1, 2
        andi    s4, s4, 1
        and     s4, s4, s2
        srli    s5, s1, 3
        andi    s5, s5, 1
        and     s5, s5, s3
        li      a1, 64
        li      a2, 2

        # ALU operation and configuration write
        EXPECT_LEGAL s2, 1
        .insn   r 0x0b, 0, 2, x2, a1, a2
        CHECK_TRAPS 2
        EXPECT_LEGAL s2, 3
        .insn   r 0x0b, 1, 6, x0, a1, x0
        CHECK_TRAPS 4

        # Correlate with codes from the code generator
        EXPECT_LEGAL s4, 5
        .insn   r 0x0b, 0, 0, x4, a1, a2
        CHECK_TRAPS 6
        EXPECT_LEGAL s4, 7
        .insn   r 0x0b, 0, 1, x12, a1, a2
        CHECK_TRAPS 8

        # MAC operation, configuration write and both butterflies
        EXPECT_LEGAL s3, 9
        .insn   r 0x2b, 0, 0, x0, a1, a2
        CHECK_TRAPS 10
        EXPECT_LEGAL s3, 11
        .insn   r 0x2b, 1, 6, x0, a1, x0
        CHECK_TRAPS 12
        EXPECT_LEGAL s5, 13
        .insn   r 0x2b, 0, 4, x0, a1, a2
        CHECK_TRAPS 14
        EXPECT_LEGAL s5, 17
        .insn   r 0x2b, 0, 6, x0, a1, a2
        CHECK_TRAPS 18

        # Pushes match the legal instructions
        slli    a3, s2, 1
        add     a3, a3, s4
        add     a3, a3, s4
        TB_READ a4, TB_ALU_PUSHES
        EXPECT_EQ a3, a4, 15
        slli    a3, s3, 1
        add     a3, a3, s5
        add     a3, a3, s5
        TB_READ a4, TB_MAC_PUSHES
        EXPECT_EQ a3, a4, 16

        li      a0, 1
        ret

        .balign 4
trap_entry:
        csrr    t4, mcause
        addi    t4, t4, -2
        bnez    t4, 1f
        addi    s6, s6, 1
        csrr    t4, mepc
        addi    t4, t4, 4
        csrw    mepc, t4
        mret
1:      li      a0, 98
        j       mbp_exit
