# ============================================================================
# top_trig_start_decide.S  A start pulse in the cycle of a fire decision
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    ROUNDS,         12

# Register use: s0 round. Trigger 3 fires while the controller is busy and
# is armed again at DFE_COUNT while its start is pending. The WFI is placed
# from mcycle at phase s0 mod 6 of the samples, so the pending start is
# taken in each cycle of a sample period, and twice in the cycle in which
# the fire of a sample stored two cycles before is decided. The start
# counts as pending for that decision, and the trigger fires on the next
# sample as missed.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 5, 0, DFE_BUFFER(0, 0, 12), 0, 0, 0, 0x1919, 19
        DFE_RUN 0, 0
        li      s0, 0
        li      a3, 0

round:
        li      a2, 3
        li      a4, 3
        la      a6, job_first
        call    arm_at
        li      t0, MBP_EVT_ARMED
1:      lw      t1, 0(t0)
        andi    t1, t1, 8
        bnez    t1, 1b
        li      a4, 0
        la      a6, job_second
        call    arm_at

# Sled of (s0 - mcycle) mod 6 nops ahead of the WFI
        li      t1, 6
        csrr    t2, mcycle
        remu    t2, t2, t1
        sub     t2, s0, t2
        addi    t2, t2, 60
        remu    t2, t2, t1
        slli    t2, t2, 2
        la      t3, 2f
        sub     t3, t3, t2
        jr      t3
        .rept   6
        nop
        .endr
2:      wfi
        j       idle

        .balign 4
job_first:
        GETREG  a5, MBP_EVT_JOB_LATE
        wfi
        j       idle

        .balign 4
job_second:
        GETREG  a5, MBP_EVT_JOB_LATE
        GETREG  a5, MBP_EVT_MISSED
        addi    s0, s0, 1
        li      t0, ROUNDS
        bltu    s0, t0, round
        li      a0, 1
        j       mbp_exit

idle:
        wfi
        j       idle

# Arms trigger a2 on channel 0 at a4 samples after DFE_COUNT with entry a6
arm_at:
        li      t0, MBP_DFE_COUNT_LO(0)
        lw      a0, 0(t0)
        add     a0, a0, a4
        slli    t0, a2, 4
        li      t1, MBP_EVT_TRIG_INDEX_LO(0)
        add     t0, t0, t1
        sw      a0, 0(t0)
        sw      zero, 4(t0)
        sw      a6, 8(t0)
        li      t1, 1
        sw      t1, -4(t0)
        ret

        DFE_LIBRARY
