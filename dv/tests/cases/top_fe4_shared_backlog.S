# ============================================================================
# top_fe4_shared_backlog.S  Late hand-backs of shared banks without overrun
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    ARCHIVE_LIST,   0x00001000
        .equ    SEGMENTS,       6
        .equ    LATE_SEGMENT,   2
        .equ    LOG2_LENGTH,    8
        .equ    MARGIN,         3
        .equ    LATE_EXTRA,     6

# Channels 0 and 1 share banks 0 and 1, channels 2 and 3 banks 4 and 5.
# Each pair's segments are handed to the ALU cluster in turn while the
# other pair keeps writing, and one hand-back of each pair comes late, so
# the outputs of both channels queue in their output FIFOs and drain
# lowest channel first.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 5, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_ALU
        DFE_SETUP 0, 29, 0, DFE_BUFFER(0, 1, LOG2_LENGTH), 0, 0, 0, 0x7171, 18
        DFE_SETUP 1, 18, 0, DFE_BUFFER(0, 1, LOG2_LENGTH), 256, 0, 0, 0x7272, 18
        DFE_SETUP 2, 48, 1, DFE_BUFFER(4, 5, 7), 256, 0, 0, 0x7373, 19
        DFE_SETUP 3, 32, 0, DFE_BUFFER(4, 5, LOG2_LENGTH), 0, 0, 0, 0x7474, 18
        GROUP_RELEASE 0xF
        li      s0, 0

# Channels 0 and 1 from segment 0, into bank 2
        li      s1, 0
        li      s2, MBP_DFE_COUNT_LO(0)
        li      s3, 0
        li      s5, SEGMENTS
        li      s7, 512
        li      s8, 2
        li      s9, 0
        li      s10, LATE_SEGMENT
        call    run_segments

# Channels 2 and 3 from the next segment of channel 3, into bank 3
        li      s2, MBP_DFE_COUNT_LO(3)
        lw      s1, 0(s2)
        srli    s1, s1, LOG2_LENGTH
        addi    s1, s1, 1
        li      s3, 4
        addi    s5, s1, SEGMENTS
        li      s7, 384
        li      s8, 3
        li      s9, 0
        addi    s10, s1, LATE_SEGMENT
        call    run_segments

        GROUP_HALT 0xF
        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_WR_COUNT(1)
        GETREG  a3, MBP_XBAR_WR_COUNT(4)
        GETREG  a3, MBP_XBAR_WR_COUNT(5)
        EXPECT_NO_OVERRUN 2
        GETREG  a3, MBP_EVT_IRQ_STATUS
        EXPECT  a3, 0, 3

        ARCHIVE_EXIT ARCHIVE_LIST, 4

# ============================================================================
# Segments of one channel pair
# ============================================================================

# s1 first segment, s2 DFE_COUNT_LO of the pair's polled channel, s3 first
# bank of the pair, s5 segment to stop at, s7 words of the pair's segments
# from offset 0, s8 archive bank, s9 archive offset, s10 the segment handed
# back late. The late hand-back waits until LATE_EXTRA outputs of the
# segment after next have started.
run_segments:
        WAIT_SEGMENT 1, LOG2_LENGTH, MARGIN
        andi    a5, s1, 1
        add     a5, a5, s3
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_FE, MBP_OWNER_ALU

        slli    t1, a5, 12
        ARCHIVE_COPY s7, s8, s9, s0

        bne     s1, s10, .Lhand_back
        WAIT_SEGMENT 2, LOG2_LENGTH, LATE_EXTRA
.Lhand_back:
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_ALU, MBP_OWNER_FE
        addi    s1, s1, 1
        blt     s1, s5, run_segments
        ret

        DFE_LIBRARY
