# ============================================================================
# top_trig_guard_start.S  Interrupt guard as a stopped channel starts
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    GUARD,          50
        .equ    SETTLE,         40
        .equ    HANDLER_LOOPS,  20
        .equ    STALE_TRIGGER,  15

# Register use: s2 the value 1, s3 interrupts taken, s4 where the job
# continues, s5 the write that stops channel 0 and s9 the one that starts it,
# s7 set by the handler, s8, s10 and s11 the addresses of DFE_CTRL, the C2H
# doorbell and the stale trigger's configuration.
#
# Each case stops channel 0, arms trigger 1 on one of its first outputs and
# starts it again, with the interrupt raised from 3 cycles before to 7 after
# the starting write. The doorbell (pending from its write + 1) places it,
# except at +1, where a stale arm two cycles ahead of the write does.

        .macro  START_CASE delay, offset
        la      s4, .Lnext\@
        li      s7, 0
        sw      s5, 0(s8)
        li      t1, SETTLE
.Ldrain\@:
        addi    t1, t1, -1
        bnez    t1, .Ldrain\@
        li      a2, 1
        li      a3, 0
        li      a4, \offset
        la      a6, job
        call    arm_at

        .if     \delay <= 0
        sw      s2, 0(s10)
        .rept   -(\delay)
        nop
        .endr
        sw      s9, 0(s8)
        .elseif \delay == 1
        sw      s2, 0(s11)
        nop
        sw      s9, 0(s8)
        .else
        sw      s9, 0(s8)
        .rept   \delay - 2
        nop
        .endr
        sw      s2, 0(s10)
        .endif
        wfi
        j       wait_start
.Lnext\@:
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s2, 1
        li      s3, 0
        li      s8, MBP_DFE_CTRL(0)
        li      s10, MBP_MBX_C2H_BELL
        li      s11, MBP_EVT_TRIG_CFG(STALE_TRIGGER)
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        DFE_SETUP 0, 16, 0, DFE_BUFFER(0, 0, 12), 0, 0x1000, 0, 0x5151, 19
        SETREG  MBP_DFE_CTRL(0), 0
        SETREG  MBP_EVT_GUARD, GUARD
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_TRIG_STALE | MBP_IRQ_C2H_BELL
        SETREG  MBP_EVT_TRIG_INDEX_LO(STALE_TRIGGER), 0
        SETREG  MBP_EVT_TRIG_INDEX_HI(STALE_TRIGGER), 0
        li      t0, 1 << 11
        csrw    mie, t0
        csrsi   mstatus, 8

# Stopped by a disable, started by an enable, trigger on the first output
        li      s5, 0
        li      s9, DFE_ENABLE
        .irp    delay, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7
        START_CASE \delay, 0
        .endr

# Stopped by a reset, released with ENABLE set, trigger on the second output
        li      s5, DFE_RESET | DFE_ENABLE
        li      s9, DFE_ENABLE
        .irp    delay, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7
        START_CASE \delay, 1
        .endr

        sw      s5, 0(s8)
        GETREG  a5, MBP_EVT_LATE
        GETREG  a5, MBP_EVT_STALE
        mv      a5, s3
        li      a0, 1
        j       mbp_exit

# An interrupt taken in the wait resumes after the WFI
wait_start:
        wfi
        j       wait_start

# The WFI that ends the job needs an interrupt behind it, so the job rings
# the doorbell when the case's interrupt was taken before the job started.
        .balign 4
job:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_JOB_LATE
        GETREG  a5, MBP_EVT_LATE
        SETREG  MBP_EVT_LATE, 1 << 1
        beqz    s7, 1f
        sw      s2, 0(s10)
1:      wfi
        jr      s4

# Long enough to cover the first outputs of the channel
        .balign 4
handler:
        li      t0, MBP_EVT_STALE
        li      t1, 1 << STALE_TRIGGER
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_TRIG_STALE | MBP_IRQ_C2H_BELL
        sw      t1, 0(t0)
        addi    s3, s3, 1
        li      s7, 1
        li      t1, HANDLER_LOOPS
1:      addi    t1, t1, -1
        bnez    t1, 1b
        mret

        TRIGGER_LIBRARY

        DFE_LIBRARY
