# ============================================================================
# top_dma_lists.S  DMA lists, page crossings, errors, abort and bank loss
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    MIXED_LIST,     0x00001200
        .equ    ERROR_LIST,     0x00001300
        .equ    ABORT_LIST,     0x00001400
        .equ    TAKEN_LIST,     0x00001500
        .equ    OUT_LIST,       0x00001600
        .equ    STATUS_SLVERR,  0x14
        .equ    STATUS_BANK,    0x34
        .equ    STATUS_ABORT,   0x44
        .equ    STATUS_LOADS,   1000

        .macro  DMA_START head
        li      t0, MBP_DMA_HEAD
        li      t1, \head
        sw      t1, 0(t0)
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_START
        sw      t1, 0(t0)
        .endm

# Poll until idle, then status in t1, error descriptor in t3, done count in t4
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
        .endm

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 5, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 6, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 7, 0, MBP_OWNER_DMA

# Multi-descriptor lists in both directions
        DMA_RUN LOAD_LIST, 2
        li      t0, MBP_DMA_DONE_COUNT
        lw      t4, 0(t0)
        EXPECT  t4, 4, 3
        DMA_RUN SAVE_LIST, 4
        DMA_RUN MIXED_LIST, 5

# Read error deep in the second descriptor
        DMA_START ERROR_LIST
        DMA_WAIT
        EXPECT  t1, STATUS_SLVERR, 6
        EXPECT  t3, ERROR_LIST + 16, 7
        EXPECT  t4, 1, 8

# Abort in mid-burst. The status is loaded in every cycle, so the first
# idle cycle is seen.
        DMA_START ABORT_LIST
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_ABORT
        sw      t1, 0(t0)
        li      t0, MBP_DMA_STATUS
        .rept   STATUS_LOADS
        lw      t1, 0(t0)
        .endr
        DMA_WAIT
        EXPECT  t1, STATUS_ABORT, 9
        EXPECT  t3, ABORT_LIST, 10
        EXPECT  t4, 0, 11
        DMA_RUN ABORT_LIST, 12

# Bank taken back from the DMA before its list finishes
        DMA_START TAKEN_LIST
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_ALU
        DMA_WAIT
        EXPECT  t1, STATUS_BANK, 13
        EXPECT  t3, TAKEN_LIST, 14
        EXPECT  t4, 0, 15
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN ABORT_LIST, 16

# Results out
        DMA_RUN OUT_LIST, 17
        li      a0, 1
        j       mbp_exit
