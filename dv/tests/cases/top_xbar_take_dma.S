# ============================================================================
# top_xbar_take_dma.S  Bank taken from a running DMA LOAD by FE
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    TAKE_BANK,      5
        .equ    CHANNEL,        1
        .equ    LOG2_LENGTH,    6
        .equ    WAITING,        5
        .equ    OUTPUTS,        64
        .equ    DRAIN,          40
        .equ    CAUSE_BANK,     3

#define LIST_STOPPED_BANK       (MBP_DMA_STATUS_ERROR | (CAUSE_BANK << 4))

# Channel 1 writes bank 5 while a LOAD of the whole bank runs into it. The
# bank goes to FE while the DMA still moves one row a cycle, so the DMA's
# last refused steps and the first outputs waiting in the output FIFO enter
# bank 5 in the same cycles.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, TAKE_BANK, 0, MBP_OWNER_DMA
        DFE_SETUP CHANNEL, 18, 0, DFE_BUFFER(TAKE_BANK, TAKE_BANK, LOG2_LENGTH), 0, 0, 0, 0x7272, 18

# LOAD started, channel released behind it
        SETREG  MBP_DMA_HEAD, LOAD_LIST
        SETREG  MBP_DMA_CTRL, MBP_DMA_CTRL_START
        GROUP_RELEASE 1 << CHANNEL

# Take the bank once outputs wait
        li      s1, WAITING
        WAIT_COUNT CHANNEL, s1
        OWN     MBP_OWN_TRANSFER, TAKE_BANK, MBP_OWNER_DMA, MBP_OWNER_FE

# The list stops with cause BANK
        li      t0, MBP_DMA_STATUS
.Lstop_poll:
        lw      t1, 0(t0)
        andi    t2, t1, MBP_DMA_STATUS_BUSY
        bnez    t2, .Lstop_poll
        EXPECT  t1, LIST_STOPPED_BANK, 2
        GETREG  a3, MBP_DMA_ERR_DESC
        EXPECT  a3, LOAD_LIST, 3

# Every output stored, no overrun
        li      s1, OUTPUTS
        WAIT_COUNT CHANNEL, s1
        li      s1, DRAIN
        call    delay
        GROUP_HALT 1 << CHANNEL
        EXPECT_NO_OVERRUN 4
        GETREG  a3, MBP_XBAR_OWN_TABLE

# Buffer out through the DMA
        OWN     MBP_OWN_TRANSFER, TAKE_BANK, MBP_OWNER_FE, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        j       mbp_exit

        DELAY_LIBRARY DRAIN
        DFE_LIBRARY
