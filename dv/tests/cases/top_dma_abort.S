# ============================================================================
# top_dma_abort.S  DMA aborts in and between descriptors
# ============================================================================

#include "top_macros.inc"

        .equ    LONG_LIST,      0x00001000
        .equ    SHORT_LIST,     0x00001100
        .equ    SAVE_LIST,      0x00001200
        .equ    FILL_LIST,      0x00001300
        .equ    GAP_LIST,       0x00001400
        .equ    IMAGE_LIST,     0x00001500
        .equ    LONG_LIST_B3,   0x00001600
        .equ    LONG_COUNT,     6
        .equ    ABORT_AFTER,    2
        .equ    STATUS_ABORT,   0x44
        .equ    START_STORES,   640

        .macro  DMA_START head
        li      t0, MBP_DMA_HEAD
        li      t1, \head
        sw      t1, 0(t0)
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_START
        sw      t1, 0(t0)
        .endm

# Poll until idle, then status in t1, error descriptor in t3, done count in
# t4 and current descriptor in s2, which the model checks through the trace
        .macro  DMA_WAIT
        li      t0, MBP_DMA_STATUS
.Lwait_poll\@:
        lw      t1, 0(t0)
        andi    t2, t1, MBP_DMA_STATUS_BUSY
        bnez    t2, .Lwait_poll\@
        li      t0, MBP_DMA_ERR_DESC
        lw      t3, 0(t0)
        li      t0, MBP_DMA_DONE_COUNT
        lw      t4, 0(t0)
        li      t0, MBP_DMA_CUR_DESC
        lw      s2, 0(t0)
        .endm

        .macro  WAIT_DONE_COUNT count
        li      t0, MBP_DMA_DONE_COUNT
        li      t2, \count
.Lcount_poll\@:
        lw      t1, 0(t0)
        bltu    t1, t2, .Lcount_poll\@
        .endm

        .macro  DMA_ABORT
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_ABORT
        sw      t1, 0(t0)
        .endm

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA

# Background rows, so that every row an abort leaves alone is known
        DMA_RUN FILL_LIST, 9

# Abort once two descriptors of the long list have completed
        DMA_START LONG_LIST
        WAIT_DONE_COUNT ABORT_AFTER
        DMA_ABORT
        li      t0, MBP_DMA_DONE_COUNT
        lw      s1, 0(t0)
        DMA_WAIT
        EXPECT  t1, STATUS_ABORT, 2

# No descriptor completes after the stop
        beq     t4, s1, 1f
        li      a0, 3
        j       mbp_exit
1:
        li      t5, ABORT_AFTER
        bltu    t4, t5, 2f
        li      t5, LONG_COUNT
        bgeu    t4, t5, 2f

# Descriptors complete in order, so the oldest one not completed follows them
        slli    t5, t4, 4
        li      t6, LONG_LIST
        add     t5, t5, t6
        beq     t3, t5, 3f
        li      a0, 4
        j       mbp_exit
2:
        li      a0, 5
        j       mbp_exit
3:

# Abort between a LOAD and the SAVE behind it. The testbench holds the
# write address channel until after the abort, so the SAVE has no burst.
        DMA_START GAP_LIST
        WAIT_DONE_COUNT 1
        DMA_ABORT
        DMA_WAIT
        EXPECT  t1, STATUS_ABORT, 10
        EXPECT  t3, GAP_LIST + 16, 11
        EXPECT  t4, 1, 12

# START in every cycle behind a second abort, on a copy of the long list
# into bank 3. The short list goes to the next START, and the first START in
# an idle cycle must be taken.
        DMA_START LONG_LIST_B3
        WAIT_DONE_COUNT 1
        li      t0, MBP_DMA_HEAD
        li      t1, SHORT_LIST
        sw      t1, 0(t0)
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_ABORT
        li      t2, MBP_DMA_CTRL_START
        sw      t1, 0(t0)
        .rept   START_STORES
        sw      t2, 0(t0)
        .endr
        DMA_WAIT
        EXPECT  t1, MBP_DMA_STATUS_DONE, 6
        EXPECT  t4, 2, 7

# Rows of the two completed descriptors out, then the bank images
        DMA_RUN SAVE_LIST, 8
        DMA_RUN IMAGE_LIST, 13
        li      a0, 1
        j       mbp_exit
