# ============================================================================
# top_xbar_take_alu.S  Bank taken from a storing ALU ADD by FE
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    TAKE_BANK,      2
        .equ    CHANNEL,        0
        .equ    LOG2_LENGTH,    6
        .equ    BUFFER_BASE,    2048
        .equ    ADD_LENGTH,     2048
        .equ    WAITING,        5
        .equ    OUTPUTS,        64
        .equ    DRAIN,          40
        .equ    START_CYCLE,    2400

# Channel 0 writes bank 2 while an ALU ADD stores its sums into the same
# bank. The bank goes to FE while the ADD still stores one step a cycle, so
# the ADD's refused stores up to its fault and the first outputs waiting in
# the output FIFO enter bank 2 in the same cycles.

        .text
        .globl  main
main:
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, TAKE_BANK, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, TAKE_BANK, MBP_OWNER_DMA, MBP_OWNER_ALU
        DFE_SETUP CHANNEL, 18, 0, DFE_BUFFER(TAKE_BANK, TAKE_BANK, LOG2_LENGTH), BUFFER_BASE, 0, 0, 0x7171, 18

# Start at a fixed cycle, so that the antenna beats find the channel
# released whatever time the loads took
        li      t0, START_CYCLE
.Lstart_wait:
        csrr    t1, mcycle
        bltu    t1, t0, .Lstart_wait

# ADD into bank 2, channel released behind it
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_B0, DESC0(0, 1, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, TAKE_BANK, LINEAR, 1)
        li      a0, ADD_LENGTH
        li      a1, 1
add_operation:
        VALU    OP_ADD, LM_OPND
        GROUP_RELEASE 1 << CHANNEL

# Take the bank once outputs wait
        li      s1, WAITING
        WAIT_COUNT CHANNEL, s1
        OWN     MBP_OWN_TRANSFER, TAKE_BANK, MBP_OWNER_ALU, MBP_OWNER_FE

# The ADD faults on its refused store
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
.Lfault_poll:
        lw      t1, 0(t0)
        andi    t1, t1, MBP_VSEQ_STATUS_FAULT
        beqz    t1, .Lfault_poll
        GETREG  a3, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        GETREG  a3, MBP_VSEQ_FAULT_PC(MBP_VALU_BASE)
        la      a4, add_operation
        EXPECT_REG a3, a4, 3
        SETREG  MBP_VSEQ_CTRL(MBP_VALU_BASE), MBP_VSEQ_CTRL_CLEAR

# Every output stored, no overrun
        li      s1, OUTPUTS
        WAIT_COUNT CHANNEL, s1
        li      s1, DRAIN
        call    delay
        GROUP_HALT 1 << CHANNEL
        EXPECT_NO_OVERRUN 4
        GETREG  a3, MBP_VSEQ_RETIRED(MBP_VALU_BASE)

# Sums and buffer out through the DMA
        OWN     MBP_OWN_TRANSFER, TAKE_BANK, MBP_OWNER_FE, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        j       mbp_exit

        DELAY_LIBRARY DRAIN
        DFE_LIBRARY
