# ============================================================================
# top_fe4_disable.S  Disabled resampling channel with a trigger near its index
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    GUARD,          8
        .equ    BEAT_PHASE,     2
        .equ    RUN_OUTPUTS,    12
        .equ    DELAYS,         18
        .equ    TRIGGER,        1
        .equ    STEP_NEAR_1_5,  0xFFFFFFFF

# Register use: s0 jobs, s1 delay of the round, s2 the value 1, s3 rounds
# released by the guard without a fire, s4 where the next round starts, s5
# trigger offset, s6 stale arms, s7 interrupts, s8 set by the job, s9 the
# round's counter preset, s10 the C2H doorbell, s11 DFE_COUNT_LO of
# channel 1.
#
# Channel 1 resamples at r = 1.5 - 2^-32 and shares bank 0 with channel 0,
# whose beats come 2 cycles later, so every output of channel 1 is ready
# with one of channel 0 and waits a cycle. Each round starts channel 1 again,
# disables it a swept number of cycles into a run, arms trigger 1 at or
# just before DFE_COUNT and rings the doorbell. The trigger fires when the
# channel still stores its index, is stale when the sample is already
# stored, and otherwise the guard holds the interrupt until the channel's
# last store.

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s0, 0
        li      s2, 1
        li      s3, 0
        li      s6, 0
        li      s7, 0
        li      s10, MBP_MBX_C2H_BELL
        li      s11, MBP_DFE_COUNT_LO(1)
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 14, 0, DFE_BUFFER(0, 0, 11), 0, 0, 0, 0xa1a1, 19
        DFE_SETUP 1, 19, 0, DFE_BUFFER(0, 0, 11), 2048, 0, 0, 0xb2b2, 19
        SETREG  MBP_DFE_RS_STEP(1), STEP_NEAR_1_5
        SETREG  MBP_DFE_RS_TAU0(1), 0x40000000
        SETREG  MBP_DFE_RS_CTRL(1), MBP_DFE_RS_ENABLE
        SETREG  MBP_EVT_GUARD, GUARD
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_C2H_BELL
        li      t0, 1 << 11
        csrw    mie, t0
        csrsi   mstatus, 8
        SETREG  MBP_DFE_CTRL(0), DFE_ENABLE
        li      s9, 0

# Trigger at DFE_COUNT, then one after
        li      s5, 0
.Loffset:
        li      s1, 0
.Lround:
        la      s4, .Lround_next
        li      s8, 0
        call    start_channel
        call    delay
        SETREG  MBP_DFE_CTRL(1), 0
        lw      a0, 0(s11)
        add     a0, a0, s5
        li      t0, MBP_EVT_TRIG_INDEX_LO(TRIGGER)
        sw      a0, 0(t0)
        sw      zero, 4(t0)
        la      t1, job
        sw      t1, 8(t0)
        li      t1, (1 << 4) | MBP_EVT_TRIG_ARM
        sw      t1, -4(t0)
        nop
        nop
        sw      s2, 0(s10)
        wfi
        j       wait_job
.Lround_next:
        addi    s9, s9, 256
        addi    s1, s1, 1
        li      t0, DELAYS
        blt     s1, t0, .Lround
        addi    s5, s5, 1
        li      t0, 2
        blt     s5, t0, .Loffset

# Every outcome occurred, and the channel lost nothing
        beqz    s0, .Lfail
        beqz    s3, .Lfail
        add     t1, s0, s3
        add     t1, t1, s6
        EXPECT  t1, 2 * DELAYS, 3
        EXPECT  s7, 2 * DELAYS, 4
        GETREG  a5, MBP_EVT_LATE
        EXPECT  a5, 0, 5
        GETREG  a5, MBP_DFE_STATUS(1)
        EXPECT  a5, 0, 6
        SETREG  MBP_DFE_CTRL(0), DFE_RESET
        GETREG  a5, MBP_XBAR_WR_COUNT(0)
        li      a0, 1
        j       mbp_exit
.Lfail:
        li      a0, 2
        j       mbp_exit

# ============================================================================
# Round steps
# ============================================================================

# Channel 1 from reset with the preset s9, then RUN_OUTPUTS outputs and a
# fixed phase of the antenna beats
start_channel:
        SETREG  MBP_DFE_CTRL(1), DFE_RESET
        li      t0, MBP_DFE_COUNT_LO(1)
        sw      s9, 0(t0)
        SETREG  MBP_DFE_CTRL(1), DFE_ENABLE
        addi    t1, s9, RUN_OUTPUTS
1:      lw      t2, 0(s11)
        bltu    t2, t1, 1b
        BEAT_ALIGN BEAT_PHASE
        ret

        DELAY_LIBRARY DELAYS

wait_job:
        wfi
        j       wait_job

# ============================================================================
# Job and interrupt
# ============================================================================

        .balign 4
job:
        GETREG  a5, MBP_EVT_JOB_LATE
        EXPECT  a5, 0, 7
        addi    s0, s0, 1
        li      s8, 1
        wfi
        j       wait_job

# After a job, or with trigger 1 still armed on the stopped channel, or
# after a stale arm, the round is over
        .balign 4
handler:
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_C2H_BELL
        sw      t1, 0(t0)
        addi    s7, s7, 1
        bnez    s8, 2f
        GETREG  t2, MBP_EVT_ARMED
        andi    t2, t2, 1 << TRIGGER
        beqz    t2, 1f
        SETREG  MBP_EVT_TRIG_CFG(TRIGGER), 1 << 4
        GETREG  t2, MBP_DFE_COUNT_LO(1)
        addi    s3, s3, 1
        j       2f
1:      GETREG  t2, MBP_EVT_STALE
        EXPECT  t2, 1 << TRIGGER, 8
        SETREG  MBP_EVT_STALE, 1 << TRIGGER
        SETREG  MBP_EVT_IRQ_STATUS, MBP_IRQ_TRIG_STALE
        addi    s6, s6, 1
2:      csrw    mepc, s4
        mret

        DFE_LIBRARY
