# ============================================================================
# top_job_chain.S  A chain of trigger jobs on both channels beside the DMA
# ============================================================================

#include "top_job_chain.inc"

        .equ    GUARD,          12

        .text
        .globl  main
main:
        CHAIN_INIT 0x13579bdf
        CHAIN_LOAD

# Channel 0 counts up to the 48-bit wrap, channel 1 across bit 32
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        DFE_SETUP 0, 9, 0, DFE_BUFFER(0, 0, 12), 0, 0xFFFFE000, 0xFFFF, 0x1111, 19
        DFE_SETUP 1, 16, 0, DFE_BUFFER(1, 1, 10), 1024, 0xFFFFFE00, 0x0, 0x2222, 19
        DFE_RUN 0, 0
        DFE_RUN 1, 0

        CHAIN_START

# ============================================================================
# Chain job
# ============================================================================

# The next trigger goes on the other channel
        CHAIN_JOB 1, 3
        CHAIN_PAIR
        CHAIN_STALE -3

# The gap on channel 0 makes the trigger fire on the first sample after it,
# so it is missed. The overrun stays flagged to the end. The trigger stays
# within EVT_GUARD of the next index, because the dropped samples bring its
# fire closer than the guard's 6 cycles a sample.
        CHAIN_GAP MBP_DFE_STATUS(0), MBP_DFE_LOST_LO(0), MBP_DFE_LOST_HI(0)
        CHAIN_TIGHT

# ============================================================================
# Routines and end
# ============================================================================

        CHAIN_LIBRARY
        CHAIN_FINISH MBP_EVT_LATE, MBP_EVT_STALE, MBP_EVT_ARMED, \
                MBP_DFE_COUNT_LO(0), MBP_DFE_COUNT_HI(0), \
                MBP_DFE_COUNT_LO(1), MBP_DFE_COUNT_HI(1), \
                MBP_XBAR_WR_COUNT(0), MBP_XBAR_WR_COUNT(1)

# The DMA handler returns to WFI well within 6 x GUARD - 10 cycles
        CHAIN_HANDLER
        DFE_LIBRARY
