# ============================================================================
# top_trig_arm_store.S  Arming writes around the store of their sample
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    ROUNDS,         24
        .equ    FIRST_BEAT,     400
        .equ    STORE_DELAY,    12
        .equ    PAD,            1
        .equ    INDEX_OFFSET,   -65

# Register use: s0 round, s1 trigger, s2 place of the arming write against
# the store of its index (0 one cycle before, 1 in the cycle, 2 one after)

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 5, 0, DFE_BUFFER(0, 0, 12), 0, 0, 0, 0x5151, 19
        DFE_RUN 0, 0
        li      s0, 0

# Each round reads mcycle, derives the index whose sample is stored a little
# later, and places the arming write with a nop sled. The sample of index k
# is stored in cycle FIRST_BEAT + 6k + STORE_DELAY of the model's count,
# and PAD and INDEX_OFFSET fit the sled to it.
round:
        andi    s1, s0, 7
        li      t1, 3
        remu    s2, s0, t1
        csrr    t2, mcycle
        li      t1, 6
        remu    t3, t2, t1
        divu    t4, t2, t1
        addi    a0, t4, INDEX_OFFSET
        slli    t0, s1, 4
        li      t1, MBP_EVT_TRIG_INDEX_LO(0)
        add     t0, t0, t1
        sw      a0, 0(t0)
        sw      zero, 4(t0)
        la      t1, job
        sw      t1, 8(t0)
        addi    t0, t0, -4
        li      t1, 1
        li      t5, 5
        sub     t5, t5, t3
        add     t5, t5, s2
        slli    t5, t5, 2
        la      t6, .Lsled_end
        sub     t6, t6, t5
        .rept   PAD
        nop
        .endr
        jr      t6
        .rept   7
        nop
        .endr
.Lsled_end:
        sw      t1, 0(t0)
        li      t1, 2
        beq     s2, t1, .Lstale
        wfi
        j       idle

# One cycle late, the arming write finds the index already stored. ARM
# reads 1 in the two cycles after the write and 0 from the third.
.Lstale:
        li      t0, MBP_EVT_ARMED
        lw      a1, 0(t0)
        lw      a2, 0(t0)
        lw      a3, 0(t0)
        lw      a4, 0(t0)
        nop
        nop
        GETREG  a5, MBP_EVT_STALE
        GETREG  a5, MBP_EVT_IRQ_STATUS
        li      t0, MBP_EVT_STALE
        li      t1, 0xFFFF
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_TRIG_STALE
        sw      t1, 0(t0)
        j       next

# Job of an on-time fire
        .balign 4
job:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_JOB_LATE
        GETREG  a5, MBP_EVT_ARMED
        GETREG  a5, MBP_EVT_MISSED
        GETREG  a5, MBP_EVT_LATE

next:
        addi    s0, s0, 1
        li      t0, ROUNDS
        bltu    s0, t0, round

        GETREG  a5, MBP_EVT_STALE
        GETREG  a5, MBP_EVT_LATE
        GETREG  a5, MBP_EVT_MISSED
        GETREG  a5, MBP_DFE_STATUS(0)
        li      a0, 1
        j       mbp_exit

idle:
        wfi
        j       idle

        DFE_LIBRARY
