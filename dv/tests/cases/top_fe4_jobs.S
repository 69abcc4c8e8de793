# ============================================================================
# top_fe4_jobs.S  A chain of trigger jobs on four channels beside the DMA
# ============================================================================

#include "top_job_chain.inc"

        .equ    GUARD,          16
        .equ    STALE_BACK,     -8
        .equ    STEP_BELOW_ONE, 0x30000000

# Channels 0 and 1 share bank 0 and take their beats in the same cycles,
# so every output of channel 1 waits one cycle behind one of channel 0.
# Channel 2 resamples at r = 0.6875, so two of its outputs can be ready 3
# cycles apart, and channel 3 at r = 1 shares bank 1 with it and waits
# whenever both are ready in one cycle. The DMA handler therefore has to
# return to WFI within 3 x GUARD - 10 cycles.

        .text
        .globl  main
main:
        CHAIN_INIT 0x2468ace1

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
        GROUP_RELEASE 0xF

# The load comes after the release, so the system bus decides no front-end
# cycle
        CHAIN_LOAD
        CHAIN_START

# ============================================================================
# Chain job
# ============================================================================

# The next trigger goes on channel s0 mod 4, and the stale case arms far
# enough back for the outputs that a resampling channel still holds
        CHAIN_JOB 3, 4
        CHAIN_PAIR
        CHAIN_STALE STALE_BACK

# Bank 0 is held while the output FIFOs of channels 0 and 1 fill, so the
# trigger on channel 0 fires on the first sample after the gap and is missed
        CHAIN_GAP MBP_DFE_STATUS(0), MBP_DFE_LOST_LO(0), MBP_DFE_LOST_HI(0), \
                MBP_DFE_STATUS(1), MBP_DFE_LOST_LO(1)
        CHAIN_TIGHT 0

# ============================================================================
# Routines and end
# ============================================================================

        CHAIN_LIBRARY
        CHAIN_FINISH MBP_EVT_LATE, MBP_EVT_STALE, MBP_EVT_ARMED, \
                MBP_DFE_COUNT_LO(0), MBP_DFE_COUNT_HI(0), \
                MBP_DFE_COUNT_LO(1), MBP_DFE_COUNT_HI(1), \
                MBP_DFE_COUNT_LO(2), MBP_DFE_COUNT_LO(3), \
                MBP_DFE_RS_TIME_INT(2), MBP_DFE_RS_TIME_FRAC(2), \
                MBP_XBAR_WR_COUNT(0), MBP_XBAR_WR_COUNT(1)
        CHAIN_HANDLER
        DFE_LIBRARY
