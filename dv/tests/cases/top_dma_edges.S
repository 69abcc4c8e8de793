# ============================================================================
# top_dma_edges.S  DMA starts, completions and stops under held channels
# ============================================================================

#include "top_macros.inc"

        .equ    FILL_LIST,      0x00001000
        .equ    WAIT_LIST,      0x00001100
        .equ    DEPTH_LIST,     0x00001200
        .equ    SHOW_LIST,      0x00001300
        .equ    TAKE_LIST,      0x00001400
        .equ    ABORT_LIST,     0x00001500
        .equ    OUT_LIST,       0x00001600
        .equ    STATUS_BANK,    0x34
        .equ    STATUS_ABORT,   0x44
        .equ    IRQ_DMA_BITS,   MBP_IRQ_DMA_DONE | MBP_IRQ_DMA_ERROR
        .equ    QUIET_TURNS,    1000

        .macro  DMA_START head
        li      t0, MBP_DMA_HEAD
        li      t1, \head
        sw      t1, 0(t0)
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_START
        sw      t1, 0(t0)
        .endm

# The testbench holds AXI channels and writes its own commands at set bus
# cycles, so the register bus is left alone for a while after a START.
        .macro  QUIET
        li      t0, QUIET_TURNS
.Lquiet\@:
        addi    t0, t0, -1
        bnez    t0, .Lquiet\@
        .endm

# Poll until idle, then status in t1, current descriptor in t2, error
# descriptor in t3, done count in t4 and the DMA interrupt bits in t5
        .macro  DMA_WAIT
        li      t0, MBP_DMA_STATUS
.Lwait_poll\@:
        lw      t1, 0(t0)
        andi    t2, t1, MBP_DMA_STATUS_BUSY
        bnez    t2, .Lwait_poll\@
        li      t0, MBP_DMA_CUR_DESC
        lw      t2, 0(t0)
        li      t0, MBP_DMA_ERR_DESC
        lw      t3, 0(t0)
        li      t0, MBP_DMA_DONE_COUNT
        lw      t4, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        lw      t5, 0(t0)
        andi    t5, t5, IRQ_DMA_BITS
        .endm

        .macro  CLEAR_DMA_IRQ
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, IRQ_DMA_BITS
        sw      t1, 0(t0)
        .endm

# Every check runs, and a mismatch sets its bit in s11
        .macro  CHECK reg, value, bit
        li      t6, \value
        beq     \reg, t6, .Lcheck_ok\@
        li      t6, \bit
        or      s11, s11, t6
.Lcheck_ok\@:
        .endm

        .text
        .globl  main
main:
        li      s11, 0
        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_DMA
        DMA_RUN FILL_LIST, 2

# Bank of D2 released while D1's write request waits
        DMA_START WAIT_LIST
        QUIET
        DMA_WAIT
        CHECK   t1, STATUS_BANK, 0x00001
        CHECK   t3, WAIT_LIST + 32, 0x00002
        CHECK   t4, 2, 0x00004

# Restart at the descriptor that stopped the list
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        li      t0, MBP_DMA_HEAD
        sw      t3, 0(t0)
        li      t0, MBP_DMA_CTRL
        li      t1, MBP_DMA_CTRL_START
        sw      t1, 0(t0)
        DMA_WAIT
        CHECK   t1, MBP_DMA_STATUS_DONE, 0x00008
        CHECK   t4, 2, 0x00010

# Prefetch depth behind a waiting write request
        DMA_START DEPTH_LIST
        QUIET
        DMA_WAIT
        CHECK   t1, MBP_DMA_STATUS_DONE, 0x00020
        CHECK   t4, 8, 0x00040

# DMA_CUR_DESC while read requests wait, read by the host
        DMA_START SHOW_LIST
        QUIET
        DMA_WAIT
        CHECK   t1, MBP_DMA_STATUS_DONE, 0x00080
        CHECK   t4, 4, 0x00100
        CHECK   t2, SHOW_LIST + 48, 0x00200

# Bank taken the cycle after the last OKAY response
        CLEAR_DMA_IRQ
        DMA_START TAKE_LIST
        QUIET
        DMA_WAIT
        CHECK   t1, MBP_DMA_STATUS_DONE, 0x00400
        CHECK   t4, 1, 0x00800
        CHECK   t5, MBP_IRQ_DMA_DONE, 0x01000

# ABORT cutting three cycles after the last read beat of a LOAD
        CLEAR_DMA_IRQ
        DMA_START ABORT_LIST
        QUIET
        DMA_WAIT
        CHECK   t1, STATUS_ABORT, 0x02000
        CHECK   t4, 1, 0x04000
        CHECK   t3, ABORT_LIST + 16, 0x08000
        CHECK   t5, IRQ_DMA_BITS, 0x10000

# Loaded rows out for the testbench
        DMA_START OUT_LIST
        DMA_WAIT
        CHECK   t1, MBP_DMA_STATUS_DONE, 0x20000

        li      a0, 1
        beqz    s11, 1f
        slli    a0, s11, 8
1:
        j       mbp_exit
