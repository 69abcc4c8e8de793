# ============================================================================
# top_dma_errors.S  DMA list errors and their memory effects
# ============================================================================

#include "top_macros.inc"

        .equ    GOOD_LIST,      0x00001000
        .equ    ZERO_ROWS,      0x00001100
        .equ    UNALIGNED,      0x00001110
        .equ    ODD_OFFSET,     0x00001120
        .equ    PAST_END,       0x00001130
        .equ    NOT_OWNED,      0x00001140
        .equ    READ_ERROR,     0x00001200
        .equ    SAVE_LIST,      0x00001300

# Start the list at head, poll until it ends and load every DMA register
        .macro  DMA_TRY head
        li      t0, MBP_DMA_HEAD
        li      t1, \head
        sw      t1, 0(t0)
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_START
        sw      t1, 0(t0)
        li      t0, MBP_DMA_STATUS
.Ltry_poll\@:
        lw      t1, 0(t0)
        andi    t2, t1, MBP_DMA_STATUS_BUSY
        bnez    t2, .Ltry_poll\@
        li      t0, MBP_DMA_CUR_DESC
        lw      t2, 0(t0)
        li      t0, MBP_DMA_ERR_DESC
        lw      t3, 0(t0)
        li      t0, MBP_DMA_DONE_COUNT
        lw      t4, 0(t0)
        .endm

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA

# Two good descriptors
        DMA_TRY GOOD_LIST
        EXPECT  t1, MBP_DMA_STATUS_DONE, 2
        EXPECT  t4, 2, 3

# Bad descriptors and a bank the DMA does not own
        DMA_TRY ZERO_ROWS
        EXPECT  t1, 0x54, 4
        EXPECT  t3, ZERO_ROWS, 5
        DMA_TRY UNALIGNED
        EXPECT  t1, 0x54, 6
        DMA_TRY ODD_OFFSET
        EXPECT  t1, 0x54, 7
        DMA_TRY PAST_END
        EXPECT  t1, 0x54, 8
        DMA_TRY NOT_OWNED
        EXPECT  t1, 0x34, 9
        EXPECT  t3, NOT_OWNED, 10

# Read error on a data row in the middle of the second descriptor
        DMA_TRY READ_ERROR
        EXPECT  t1, 0x14, 11
        EXPECT  t3, READ_ERROR + 16, 12
        EXPECT  t4, 1, 13
        li      t0, MBP_EVT_IRQ_STATUS
        lw      t1, 0(t0)
        EXPECT  t1, MBP_IRQ_DMA_DONE | MBP_IRQ_DMA_ERROR, 14

# Bank 0 out
        DMA_TRY SAVE_LIST
        EXPECT  t1, MBP_DMA_STATUS_DONE, 15
        li      a0, 1
        j       mbp_exit
