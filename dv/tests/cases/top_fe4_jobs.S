# ============================================================================
# top_fe4_jobs.S  A chain of trigger jobs on four channels beside the DMA
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    LOOP_LIST,      0x00001100
        .equ    SAVE_LIST,      0x00001200
        .equ    JOBS,           1100
        .equ    CHAIN,          13
        .equ    STALE_TRIGGER,  13
        .equ    PAIR_TRIGGER,   14
        .equ    GUARD,          16
        .equ    STALE_BACK,     -8
        .equ    TIGHT_AHEAD,    6
        .equ    TIGHT_SPIN,     3
        .equ    GAP_HOLD,       60
        .equ    GAP_AHEAD,      11
        .equ    STEP_BELOW_ONE, 0x30000000

# Register use across jobs: s0 jobs run, s1 generator state, s2 ALU
# retire count, s10 DMA interrupts, s11 set once the DMA loop must stop.
#
# Channels 0 and 1 share bank 0 and take their beats in the same cycles,
# so every output of channel 1 waits one cycle behind one of channel 0.
# Channel 2 resamples at r = 0.6875, so two of its outputs can be ready 3
# cycles apart, and channel 3 at r = 1 shares bank 1 with it and waits
# whenever both are ready in one cycle. The DMA handler therefore has to
# return to WFI within 3 x GUARD - 10 cycles.

        .text
        .globl  main
main:
        la      t0, dma_handler
        csrw    mtvec, t0
        li      s0, 0
        li      s1, 0x2468ace1
        li      s2, 0
        li      s10, 0
        li      s11, 0

# Channel 0 counts up to the 48-bit wrap and channel 1 across bit 32
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        DFE_SETUP 0, 9, 0, DFE_BUFFER(0, 0, 11), 0, 0xFFFFE000, 0xFFFF, 0x1111, 19
        DFE_SETUP 1, 30, 1, DFE_BUFFER(0, 0, 11), 2048, 0xFFFFFE00, 0x0, 0x2222, 19
        DFE_SETUP 2, 16, 0, DFE_BUFFER(1, 1, 11), 0, 0x40000000, 0x7, 0x3333, 19
        SETREG  MBP_DFE_RS_STEP(2), STEP_BELOW_ONE
        SETREG  MBP_DFE_RS_TAU0(2), 0x9e3779b9
        SETREG  MBP_DFE_RS_CTRL(2), MBP_DFE_RS_ENABLE
        DFE_SETUP 3, 21, 1, DFE_BUFFER(1, 1, 11), 2048, 0x00001000, 0x8000, 0x4444, 19
        SETREG  MBP_DFE_RS_STEP(3), MBP_DFE_RS_STEP_UNITY
        SETREG  MBP_DFE_RS_CTRL(3), MBP_DFE_RS_ENABLE
        SETREG  MBP_DFE_GROUP_CTRL, 0xF | MBP_DFE_GROUP_ENABLE | MBP_DFE_GROUP_WR_ENABLE | MBP_DFE_GROUP_WR_RESET

# Samples for the jobs' vector work and for the DMA loop. The load comes
# after the release, so the system bus decides no front-end cycle.
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 5, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 6, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_DMA, MBP_OWNER_ALU

# First trigger 40 samples ahead on channel 0
        li      a2, -1
        li      a3, 0
        li      a4, 40
        call    arm_next

# DMA loop with its done interrupt for the controller
        SETREG  MBP_EVT_GUARD, GUARD
        SETREG  MBP_EVT_IRQ_EN_CTL, MBP_IRQ_DMA_DONE
        li      t0, 1 << 11
        csrw    mie, t0
        csrsi   mstatus, 8
        SETREG  MBP_DMA_HEAD, LOOP_LIST
        SETREG  MBP_DMA_CTRL, MBP_DMA_CTRL_START
idle:
        wfi
        j       idle

# ============================================================================
# Chain job
# ============================================================================

# Every job runs two vector operations of drawn lengths, arms the next
# trigger of the chain on the next channel and returns to WFI. Some jobs
# also make one of the special cases, chosen by the job number.
        .balign 4
job:
        li      t0, MBP_EVT_JOB
        lw      a2, 0(t0)
        andi    a2, a2, 15
        addi    s0, s0, 1
        slli    t0, s1, 13
        xor     s1, s1, t0
        srli    t0, s1, 17
        xor     s1, s1, t0
        slli    t0, s1, 5
        xor     s1, s1, t0

# ADD of bank 2 and bank 3 into bank 5, then a CORR of bank 2 with dumps
        andi    t1, s1, 0x7FC
        li      t0, 1 << 18
        or      t1, t1, t0
        li      t0, 2 << 12
        or      t2, t1, t0
        .insn r 0x0b, 1, CFG_A0, x0, t2, x0
        li      t0, 3 << 12
        or      t2, t1, t0
        .insn r 0x0b, 1, CFG_B0, x0, t2, x0
        li      t0, 5 << 12
        or      t2, t1, t0
        .insn r 0x0b, 1, CFG_S0, x0, t2, x0
        srli    a0, s1, 12
        andi    a0, a0, 63
        addi    a0, a0, 2
        srli    a1, s1, 20
        VALU    OP_ADD, LM_OPND
        VCFG    CFG_POST, POST(8, 2)
        srli    a0, s1, 8
        andi    a0, a0, 0x78
        addi    a0, a0, 16
        li      a1, 0
        VALU    OP_CORR, LM_ONE
        addi    s2, s2, 2

# Sticky bits of the trigger unit, read and cleared
        li      t0, MBP_EVT_MISSED
        lw      a5, 0(t0)
        sw      a5, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_TRIG_MISS
        sw      t1, 0(t0)

# Last job: no next trigger
        li      t0, JOBS
        bgeu    s0, t0, finish

# Next trigger on the next channel
        andi    a3, s0, 3
        srli    a4, s1, 24
        andi    a4, a4, 15
        addi    a4, a4, 18

        andi    t1, s0, 127
        li      t0, 50
        beq     t1, t0, .Lstale
        li      t0, 30
        beq     t1, t0, .Lpair
        andi    t1, s0, 255
        li      t0, 100
        beq     t1, t0, .Lgap
        andi    t1, s0, 7
        li      t0, 4
        beq     t1, t0, .Ltight
        call    arm_next
        wfi
        j       idle

# Two triggers on one sample; the pair trigger starts late
.Lpair:
        call    arm_next
        li      a2, PAIR_TRIGGER
        la      a6, late_job
        call    arm_write
        wfi
        j       idle

# A trigger armed for a sample already stored, far enough back for the
# outputs that a resampling channel still holds
.Lstale:
        call    arm_next
        li      a2, STALE_TRIGGER
        li      a4, STALE_BACK
        la      a6, job
        call    arm_at
        nop
        nop
        GETREG  a5, MBP_EVT_STALE
        GETREG  a5, MBP_EVT_ARMED
        li      t0, MBP_EVT_STALE
        li      t1, 1 << STALE_TRIGGER
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_TRIG_STALE
        sw      t1, 0(t0)
        wfi
        j       idle

# A trigger inside an output overrun of channels 0 and 1: bank 0 is held
# while both output FIFOs fill, so the trigger on channel 0 fires on the
# first sample after the gap and is missed
.Lgap:
        li      a3, 0
        li      a4, GAP_AHEAD
        call    arm_next
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_FE, MBP_OWNER_ALU
        li      t1, GAP_HOLD
.Lgap_hold:
        addi    t1, t1, -1
        bnez    t1, .Lgap_hold
        GETREG  a5, MBP_DFE_STATUS(0)
        GETREG  a5, MBP_DFE_LOST_LO(0)
        GETREG  a5, MBP_DFE_LOST_HI(0)
        GETREG  a5, MBP_DFE_STATUS(1)
        GETREG  a5, MBP_DFE_LOST_LO(1)
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_ALU, MBP_OWNER_FE
        wfi
        j       idle

# A trigger close ahead on channel 0 and a WFI swept across the cycle it
# fires in
.Ltight:
        li      a3, 0
        li      a4, TIGHT_AHEAD
        call    arm_next
        li      t1, TIGHT_SPIN
.Ltight_spin:
        addi    t1, t1, -1
        bnez    t1, .Ltight_spin
        nop
        nop
        srli    t1, s0, 3
        andi    t1, t1, 7
        slli    t1, t1, 2
        la      t0, .Ltight_wfi
        sub     t0, t0, t1
        jr      t0
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
.Ltight_wfi:
        wfi
        j       idle

# ============================================================================
# Second job of a shared sample
# ============================================================================

        .balign 4
late_job:
        GETREG  a5, MBP_EVT_JOB
        GETREG  a5, MBP_EVT_JOB_LATE
        GETREG  a5, MBP_EVT_LATE
        li      t0, MBP_EVT_LATE
        sw      a5, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_TRIG_LATE
        sw      t1, 0(t0)
        wfi
        j       idle

# ============================================================================
# Trigger arming
# ============================================================================

# Arms the trigger after a2 in the chain on channel a3, a4 samples after the
# channel's next index, with entry job; a2 becomes that trigger
arm_next:
        addi    a2, a2, 1
        li      t0, CHAIN
        bltu    a2, t0, 1f
        li      a2, 0
1:      la      a6, job

# Arms trigger a2 on channel a3 with entry a6, a4 samples (may be negative)
# after the next index, which is left in a1:a0
arm_at:
        li      t0, MBP_DFE_COUNT_LO(0)
        slli    t1, a3, 8
        add     t0, t0, t1
        lw      a0, 0(t0)
        lw      a1, 4(t0)
        add     t1, a0, a4
        sltu    t2, t1, a0
        srai    t0, a4, 31
        add     a1, a1, t0
        add     a1, a1, t2
        mv      a0, t1
        li      t0, 0xFFFF
        and     a1, a1, t0

# Arms trigger a2 at index a1:a0 on channel a3 with entry a6
arm_write:
        slli    t0, a2, 4
        li      t1, MBP_EVT_TRIG_INDEX_LO(0)
        add     t0, t0, t1
        sw      a0, 0(t0)
        sw      a1, 4(t0)
        sw      a6, 8(t0)
        slli    t1, a3, 4
        ori     t1, t1, 1
        sw      t1, -4(t0)
        ret

# ============================================================================
# End
# ============================================================================

finish:
        li      s11, 1
        li      t0, MBP_DMA_STATUS
.Lwait_dma:
        lw      t1, 0(t0)
        andi    t1, t1, MBP_DMA_STATUS_BUSY
        bnez    t1, .Lwait_dma
        csrci   mstatus, 8
        li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
.Lwait_alu:
        lw      t1, 0(t0)
        bltu    t1, s2, .Lwait_alu
        GETREG  a5, MBP_EVT_LATE
        GETREG  a5, MBP_EVT_STALE
        GETREG  a5, MBP_EVT_ARMED
        GETREG  a5, MBP_DFE_COUNT_LO(0)
        GETREG  a5, MBP_DFE_COUNT_HI(0)
        GETREG  a5, MBP_DFE_COUNT_LO(1)
        GETREG  a5, MBP_DFE_COUNT_HI(1)
        GETREG  a5, MBP_DFE_COUNT_LO(2)
        GETREG  a5, MBP_DFE_COUNT_LO(3)
        GETREG  a5, MBP_DFE_RS_TIME_INT(2)
        GETREG  a5, MBP_DFE_RS_TIME_FRAC(2)
        GETREG  a5, MBP_XBAR_WR_COUNT(0)
        GETREG  a5, MBP_XBAR_WR_COUNT(1)
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        j       mbp_exit

# ============================================================================
# DMA done interrupt
# ============================================================================

# Restarts the SAVE loop until the chain ends
        .balign 4
dma_handler:
        addi    sp, sp, -16
        sw      t0, 0(sp)
        sw      t1, 4(sp)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_DMA_DONE
        sw      t1, 0(t0)
        addi    s10, s10, 1
        bnez    s11, 1f
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_START
        sw      t1, 0(t0)
1:      lw      t0, 0(sp)
        lw      t1, 4(sp)
        addi    sp, sp, 16
        mret

        DFE_LIBRARY
