# ============================================================================
# ctl_job.S  WFI, job starts on time and late, interrupts held by a job
# ============================================================================

# The testbench stands in for the trigger unit: a write to TB_JOB_SAMPLE
# names the sample cycle S, and the start pulse comes in cycle S + 6, or in
# the first cycle of the wait when the controller reaches WFI later.

#include "ctl_macros.inc"

        .equ    CAUSE_EXT, 0x8000000B

        .text
        .globl  main
main:
        li      a5, TB_BASE
        la      a1, trap_entry
        csrw    mtvec, a1
        li      s6, 0
        li      a1, 0x800
        csrw    mie, a1
        csrsi   mstatus, 8

# ============================================================================
# On time: the first job instruction is in EX in cycle S + 9
# ============================================================================
        la      a1, job_1
        sw      a1, TB_JOB_ENTRY(a5)
        TB_WRITE TB_JOB_SAMPLE, 20
        wfi
        j       job_fail

        .balign 4
job_1:  csrr    t0, mcycle
        TB_READ a1, TB_JOB_SAMPLE
        addi    a1, a1, 9
        EXPECT_EQ t0, a1, 1

        # The external interrupt waits for the end of the job
        TB_WRITE TB_IRQ_EXT, 1
        .rept   10
        nop
        .endr
        EXPECT  s6, 0, 2
        csrr    a1, mip
        EXPECT  a1, 0x800, 3

        # and is taken in the wait after the WFI, returning past it
        csrr    t0, mcycle
        wfi
after_1:
        EXPECT  s6, 1, 4
        EXPECT  s3, CAUSE_EXT, 5
        la      t4, after_1
        EXPECT_EQ s4, t4, 6
        sub     t1, tp, t0
        EXPECT  t1, 6, 7

# ============================================================================
# Late: the job starts 4 cycles after the WFI is in EX
# ============================================================================
        la      a1, job_2
        sw      a1, TB_JOB_ENTRY(a5)
        TB_WRITE TB_JOB_SAMPLE, 2
        li      a2, 1000
        li      a3, 3
        div     a2, a2, a3
        csrr    t0, mcycle
        wfi
        j       job_fail

        .balign 4
job_2:  csrr    t1, mcycle
        sub     t1, t1, t0
        EXPECT  t1, 5, 10
        TB_READ a1, TB_JOB_START_CYCLE
        sub     a1, a1, t0
        EXPECT  a1, 2, 11

# ============================================================================
# A job start and an interrupt in one cycle: the job starts
# ============================================================================
        la      a1, job_3
        sw      a1, TB_JOB_ENTRY(a5)
        TB_WRITE TB_JOB_SAMPLE, 20
        TB_WRITE TB_IRQ_EXT_AT, 24
        wfi
        j       job_fail

        .balign 4
job_3:  csrr    t0, mcycle
        TB_READ a1, TB_JOB_SAMPLE
        addi    a1, a1, 9
        EXPECT_EQ t0, a1, 20
        TB_READ a1, TB_IRQ_EXT_AT
        TB_READ a2, TB_JOB_START_CYCLE
        EXPECT_EQ a1, a2, 21
        EXPECT  s6, 1, 22
        csrr    a1, mip
        EXPECT  a1, 0x800, 23
        csrr    t0, mcycle
        wfi
after_3:
        EXPECT  s6, 2, 24
        la      t4, after_3
        EXPECT_EQ s4, t4, 25
        sub     t1, tp, t0
        EXPECT  t1, 6, 26

        li      a0, 1
        ret

job_fail:
        li      a0, 96
        j       mbp_exit

# ============================================================================
# Interrupt handler
# ============================================================================
        .balign 4
trap_entry:
        csrr    tp, mcycle
        csrr    s3, mcause
        csrr    s4, mepc
        addi    s6, s6, 1
        sw      zero, TB_IRQ_EXT(a5)
        mret
