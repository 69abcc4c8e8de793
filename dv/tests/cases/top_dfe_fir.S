# ============================================================================
# top_dfe_fir.S  Filter outputs and segment hand-back on both channels
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    SAVE_LIST,      0x00001000
        .equ    MARGIN,         3
        .equ    LATE_EXTRA,     14

        .data
irq_count:      .word   0
irq_bits:       .word   0

        .text
        .globl  main
main:
        OVERRUN_INTERRUPTS MBP_IRQ_FE0_OVR | MBP_IRQ_FE1_OVR

# Buffers to the front end, archives to the ALU cluster
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 5, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_ALU
        li      s0, 0

# Channel 0, 32 taps at decimation 1, a late hand-back in segment 4
        DFE_SETUP 0, 32, 0, DFE_BUFFER(0, 1, 6), 128, 0, 0, 0x1234567, 18
        DFE_RUN 0, 0
        li      s1, 0
        li      s3, 0
        li      s4, 1
        li      s5, 8
        li      s6, 6
        li      s8, 2
        li      s9, 0
        li      s10, 4
        li      s11, 128
        call    run_segments
        SETREG  MBP_DFE_CTRL(0), DFE_RESET
        GETREG  a3, MBP_DFE_STATUS(0)
        EXPECT  a3, 1, 2
        GETREG  a3, MBP_DFE_LOST_LO(0)
        GETREG  a3, MBP_DFE_LOST_HI(0)
        SETREG  MBP_DFE_STATUS(0), 1

# Channel 1, 64 taps at decimation 2, a burst into the input FIFO
        DFE_SETUP 1, 64, 1, DFE_BUFFER(4, 5, 7), 0x280, 0, 0, 0x2468ace, 19
        DFE_RUN 1, 1
        li      s1, 1
        li      s3, 4
        li      s4, 5
        li      s5, 4
        li      s6, 7
        li      s8, 3
        li      s9, 0
        li      s10, -1
        li      s11, 0x280
        call    run_segments
        SETREG  MBP_DFE_CTRL(1), DFE_RESET
        GETREG  a3, MBP_DFE_STATUS(1)
        EXPECT  a3, 1, 3
        GETREG  a3, MBP_DFE_LOST_LO(1)
        SETREG  MBP_DFE_STATUS(1), 1

# Channel 0, 64 taps at decimation 4, buffer from offset 0
        DFE_SETUP 0, 64, 2, DFE_BUFFER(0, 1, 6), 0, 0, 0, 0x7654321, 19
        DFE_RUN 0, 2
        li      s1, 0
        li      s3, 0
        li      s4, 1
        li      s5, 4
        li      s6, 6
        li      s8, 2
        li      s9, 512
        li      s10, -1
        li      s11, 0
        call    run_segments
        SETREG  MBP_DFE_CTRL(0), DFE_RESET

# Channel 1, 64 taps at decimation 8 on saturating samples, last segment of the bank
        DFE_SETUP 1, 64, 3, DFE_BUFFER(5, 4, 6), 0xFC0, 0, 0, 0x0badcafe, 17
        DFE_RUN 1, 3
        li      s1, 1
        li      s3, 5
        li      s4, 4
        li      s5, 2
        li      s6, 6
        li      s8, 3
        li      s9, 512
        li      s10, -1
        li      s11, 0xFC0
        call    run_segments
        SETREG  MBP_DFE_CTRL(1), DFE_RESET

# Counts of every buffer bank and the interrupts taken
        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_WR_COUNT(1)
        GETREG  a3, MBP_XBAR_WR_COUNT(4)
        GETREG  a3, MBP_XBAR_WR_COUNT(5)
        GETREG  a3, MBP_DFE_COUNT_LO(0)
        GETREG  a3, MBP_DFE_COUNT_LO(1)
        la      t0, irq_count
        lw      a3, 0(t0)
        EXPECT  a3, 2, 4
        la      t0, irq_bits
        lw      a3, 0(t0)
        EXPECT  a3, MBP_IRQ_FE0_OVR | MBP_IRQ_FE1_OVR, 5

# Archives out
        ARCHIVE_EXIT SAVE_LIST, 6

# ============================================================================
# Segments of one channel
# ============================================================================

# s1 channel, s3 and s4 the bank pair, s5 segments, s6 log2 of the segment
# length, s8 archive bank, s9 archive offset, s10 the segment handed back
# late, s11 segment base. Segment k is copied into the archive once the
# filter has completed MARGIN outputs of the next one.
run_segments:
        slli    s2, s1, 8
        li      t0, MBP_DFE_COUNT_LO(0)
        add     s2, s2, t0
        li      s7, 1
        sll     s7, s7, s6
        li      a3, 0
.Lsegment:
        addi    a4, a3, 1
        sll     a4, a4, s6
        addi    a4, a4, MARGIN
.Lwait_done:
        lw      t1, 0(s2)
        bltu    t1, a4, .Lwait_done
        andi    t2, a3, 1
        mv      a5, s3
        beqz    t2, .Lfirst_bank
        mv      a5, s4
.Lfirst_bank:
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_FE, MBP_OWNER_ALU

# Copy with THR at threshold 0
        slli    t1, a5, 12
        or      t1, t1, s11
        ARCHIVE_COPY s7, s8, s9, s0

# A late hand-back lets the next segment's outputs fill the output FIFO
        bne     a3, s10, .Lhand_back
        addi    a4, a3, 2
        sll     a4, a4, s6
        addi    a4, a4, LATE_EXTRA
.Lwait_late:
        lw      t1, 0(s2)
        bltu    t1, a4, .Lwait_late
.Lhand_back:
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_ALU, MBP_OWNER_FE
        addi    a3, a3, 1
        blt     a3, s5, .Lsegment
        ret

        OVERRUN_HANDLER
        DFE_LIBRARY
