# ============================================================================
# top_trig_window.S  Trigger indices at the edge of the comparison window
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    HALF,           0x8000
        .equ    FAR,            100

# Register use: s4 and s5 the channel's next index (bits 31:0 and 47:32)
# while it stands still

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 5, 0, DFE_BUFFER(0, 0, 12), 0, 0xFFFFFFF0, 0xFFFF, 0x7171, 19
        DFE_RUN 0, 0

# Run across the 48-bit wrap, then disable the channel and let it finish, so
# its next index stands still while the triggers are written
        li      t0, MBP_DFE_COUNT_HI(0)
1:      lw      t1, 0(t0)
        bnez    t1, 1b
        li      t2, 8
        li      t0, MBP_DFE_COUNT_LO(0)
2:      lw      t1, 0(t0)
        bltu    t1, t2, 2b
        SETREG  MBP_DFE_CTRL(0), 0
        li      t1, 60
3:      addi    t1, t1, -1
        bnez    t1, 3b
        GETREG  s4, MBP_DFE_COUNT_LO(0)
        GETREG  s5, MBP_DFE_COUNT_HI(0)

# Arming writes 2^47 - 1, 2^47 and 2^47 + 1 after the next index, one
# before it and one at it. Only the first and the fourth arm.
        li      a2, 0
        li      a4, 0
        li      a5, HALF
        la      a6, job
        call    arm_rel
        li      a2, 1
        li      a4, -1
        call    arm_rel
        li      a2, 2
        li      a4, 1
        call    arm_rel
        li      a2, 3
        li      a4, -1
        li      a5, 0
        call    arm_rel
        li      a2, 4
        li      a4, 0
        call    arm_rel

# Triggers armed far ahead and then moved 2^47 + 1 and 2^47 after the next
# index. The first fires on the next sample as a missed trigger, the second
# never fires.
        li      a2, 5
        li      a4, FAR
        li      a5, 0
        la      a6, missed_job
        call    arm_rel
        li      a2, 5
        li      a4, 1
        li      a5, HALF
        call    move_rel
        li      a2, 6
        li      a4, FAR
        li      a5, 0
        call    arm_rel
        li      a2, 6
        li      a4, 0
        li      a5, HALF
        call    move_rel
        nop
        nop
        nop
        GETREG  a3, MBP_EVT_ARMED
        GETREG  a3, MBP_EVT_STALE
        GETREG  a3, MBP_EVT_IRQ_STATUS

# Restart the channel. Triggers 4 and 5 fire on its first sample.
        SETREG  MBP_DFE_CTRL(0), DFE_ENABLE
        wfi
        j       idle

        .balign 4
job:
        GETREG  a3, MBP_EVT_JOB
        GETREG  a3, MBP_EVT_JOB_LATE
        GETREG  a3, MBP_EVT_ARMED
        GETREG  a3, MBP_EVT_MISSED
        wfi
        j       idle

# Second start on the same sample, late. Triggers 1 and 6 stay armed
# while the channel runs on.
        .balign 4
missed_job:
        GETREG  a3, MBP_EVT_JOB
        GETREG  a3, MBP_EVT_JOB_LATE
        GETREG  a3, MBP_EVT_MISSED
        GETREG  a3, MBP_EVT_LATE
        GETREG  a3, MBP_EVT_IRQ_STATUS
        addi    t2, s4, 200
        li      t0, MBP_DFE_COUNT_LO(0)
4:      lw      t1, 0(t0)
        bltu    t1, t2, 4b
        GETREG  a3, MBP_EVT_ARMED
        GETREG  a3, MBP_EVT_MISSED
        li      t0, MBP_EVT_TRIG_CFG(6)
        lw      a3, 0(t0)
        lw      a3, 4(t0)
        lw      a3, 8(t0)
        SETREG  MBP_DFE_CTRL(0), DFE_RESET
        li      a0, 1
        j       mbp_exit

idle:
        wfi
        j       idle

# ============================================================================
# Trigger writes
# ============================================================================

# Index of trigger a2 set to the next index plus a5 << 32 plus a4 (signed),
# low word first; a1:a0 receive the index
move_rel:
        add     a0, s4, a4
        sltu    t2, a0, s4
        srai    t0, a4, 31
        add     a1, s5, t0
        add     a1, a1, t2
        add     a1, a1, a5
        li      t0, 0xFFFF
        and     a1, a1, t0
        slli    t0, a2, 4
        li      t1, MBP_EVT_TRIG_INDEX_LO(0)
        add     t0, t0, t1
        sw      a0, 0(t0)
        sw      a1, 4(t0)
        ret

# The same, then entry a6 and the arming write on channel 0
arm_rel:
        mv      a7, ra
        call    move_rel
        mv      ra, a7
        sw      a6, 8(t0)
        li      t1, 1
        sw      t1, -4(t0)
        ret

        DFE_LIBRARY
