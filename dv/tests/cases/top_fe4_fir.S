# ============================================================================
# top_fe4_fir.S  Segment hand-back on four channels in two shared banks
# ============================================================================

#include "top_fe4_plan.inc"

# Segment lengths are 512 / D, so every channel starts a segment on the same
# input beat and both banks of a pair are free for a whole segment period.
# Channels 0 and 1 share banks 0 and 1, channels 2 and 3 banks 4 and 5.
        .equ    SAVE_LIST,      0x00001000
        .equ    SEGMENTS,       5
        .equ    LATE_A,         1
        .equ    LATE_B,         3

# Pair table
        .equ    PAIR_BANKS,     0
        .equ    PAIR_ARCHIVE,   8
        .equ    PAIR_OFFSET,    12
        .equ    PAIR_LATE,      16
        .equ    PAIR_FIRST,     20
        .equ    PAIR_SECOND,    32
        .equ    PAIR_EXTRA,     44

        .data
        .balign 4
irq_count:      .word   0
irq_bits:       .word   0

# Banks, archive bank and offset, late segment, two channels (number, base,
# log2 of the segment length) and the outputs of the second channel that a
# late hand-back waits for
pair_a:
        .word   0, 1, 2, 0, LATE_A
        .word   0, 0x000, 9
        .word   1, 0x800, 8
        .word   14
pair_b:
        .word   4, 5, 3, 0, LATE_B
        .word   2, 0x200, 7
        .word   3, 0x400, 6
        .word   12

        .text
        .globl  main
main:
        OVERRUN_INTERRUPTS MBP_IRQ_FE0_OVR | MBP_IRQ_FE1_OVR | MBP_IRQ_FE2_OVR | MBP_IRQ_FE3_OVR

# Buffers to the front end, archives to the ALU cluster
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 5, 0, MBP_OWNER_FE
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_ALU

# Odd taps at decimation 1, even at 2 and 4, odd above 32 at 8
        DFE_SETUP 0, 31, 0, DFE_BUFFER(0, 1, 9), 0x000, 0, 0, 0x13572468, 18
        DFE_SETUP 1, 48, 1, DFE_BUFFER(0, 1, 8), 0x800, 0, 0, 0x2468ace1, 19
        DFE_SETUP 2, 64, 2, DFE_BUFFER(4, 5, 7), 0x200, 0, 0, 0x0f1e2d3c, 19
        DFE_SETUP 3, 33, 3, DFE_BUFFER(4, 5, 6), 0x400, 0, 0, 0x5a5aa5a5, 18
        GROUP_RELEASE 0xF

# Segments; the pair handed back late is served last
        li      s0, 0
        li      s2, 0
.Lsegment:
        addi    s3, s2, 1
        slli    t2, s3, 9
        addi    t2, t2, 4
        WAIT_COUNT 0, t2
        slli    t2, s3, 8
        addi    t2, t2, 2
        WAIT_COUNT 1, t2
        slli    t2, s3, 7
        addi    t2, t2, 1
        WAIT_COUNT 2, t2
        slli    t2, s3, 6
        addi    t2, t2, 1
        WAIT_COUNT 3, t2

        li      t0, LATE_B
        beq     s2, t0, .Lpair_a_first
        la      s1, pair_b
        call    service_pair
        la      s1, pair_a
        call    service_pair
        j       .Lsegment_done
.Lpair_a_first:
        la      s1, pair_a
        call    service_pair
        la      s1, pair_b
        call    service_pair
.Lsegment_done:
        addi    s2, s2, 1
        li      t0, SEGMENTS
        blt     s2, t0, .Lsegment

# Every channel overran once; s4 walks DFE_STATUS, with DFE_LOST above and
# DFE_COUNT_LO below it
        GROUP_HALT 0xF
        li      s3, 0
.Lstatus:
        slli    s4, s3, 8
        li      t0, MBP_DFE_STATUS(0)
        add     s4, s4, t0
        lw      a3, 0(s4)
        EXPECT  a3, 1, 2
        lw      a3, 4(s4)
        lw      a3, 8(s4)
        lw      a3, -8(s4)
        li      t1, 1
        sw      t1, 0(s4)
        lw      a3, 0(s4)
        EXPECT  a3, 0, 3
        addi    s3, s3, 1
        li      t0, 4
        bne     s3, t0, .Lstatus

        GETREG  a3, MBP_XBAR_WR_COUNT(0)
        GETREG  a3, MBP_XBAR_WR_COUNT(1)
        GETREG  a3, MBP_XBAR_WR_COUNT(4)
        GETREG  a3, MBP_XBAR_WR_COUNT(5)
        la      t0, irq_count
        lw      a3, 0(t0)
        la      t0, irq_bits
        lw      a3, 0(t0)
        EXPECT  a3, MBP_IRQ_FE0_OVR | MBP_IRQ_FE1_OVR | MBP_IRQ_FE2_OVR | MBP_IRQ_FE3_OVR, 4

# Archives out
        ARCHIVE_EXIT SAVE_LIST, 5

# ============================================================================
# Hand-back of one bank pair
# ============================================================================

# s1 pair table, s2 segment, s0 ALU operations so far. Segment s2 of both
# channels is copied to the archive with THR at threshold 0.
service_pair:
        addi    sp, sp, -4
        sw      ra, 0(sp)
        andi    t1, s2, 1
        slli    t1, t1, 2
        add     t1, t1, s1
        lw      s4, PAIR_BANKS(t1)
        OWN_REG MBP_OWN_TRANSFER, s4, MBP_OWNER_FE, MBP_OWNER_ALU
        addi    a2, s1, PAIR_FIRST
        call    copy_segment
        addi    a2, s1, PAIR_SECOND
        call    copy_segment
        li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
.Lwait_copy:
        lw      t1, 0(t0)
        bltu    t1, s0, .Lwait_copy

# A late hand-back lets outputs of segment s2 + 2 overrun the output FIFOs
        lw      t1, PAIR_LATE(s1)
        bne     t1, s2, .Lhand_back
        lw      t2, PAIR_SECOND + 8(s1)
        addi    t1, s2, 2
        sll     t2, t1, t2
        lw      t1, PAIR_EXTRA(s1)
        add     t2, t2, t1
        lw      t1, PAIR_SECOND(s1)
        slli    t1, t1, 8
        li      t0, MBP_DFE_COUNT_LO(0)
        add     t0, t0, t1
.Lwait_late:
        lw      t1, 0(t0)
        bltu    t1, t2, .Lwait_late
.Lhand_back:
        OWN_REG MBP_OWN_TRANSFER, s4, MBP_OWNER_ALU, MBP_OWNER_FE
        lw      ra, 0(sp)
        addi    sp, sp, 4
        ret

# a2 channel record of the pair at s1, s4 the bank
copy_segment:
        lw      t2, 4(a2)
        slli    t1, s4, 12
        or      t1, t1, t2
        li      t0, 1 << 18
        or      t1, t1, t0
        .insn r 0x0b, 1, CFG_A0, x0, t1, x0
        lw      t3, PAIR_ARCHIVE(s1)
        lw      t2, PAIR_OFFSET(s1)
        slli    t1, t3, 12
        or      t1, t1, t2
        li      t0, 1 << 18
        or      t1, t1, t0
        .insn r 0x0b, 1, CFG_S0, x0, t1, x0
        lw      t3, 8(a2)
        li      a0, 1
        sll     a0, a0, t3
        li      a1, 0
        VALU    OP_THR, LM_ONE
        add     t2, t2, a0
        li      t0, 0xFFF
        and     t2, t2, t0
        sw      t2, PAIR_OFFSET(s1)
        addi    s0, s0, 1
        ret

        OVERRUN_HANDLER
        DFE_LIBRARY
