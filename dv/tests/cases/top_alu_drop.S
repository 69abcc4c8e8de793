# ============================================================================
# top_alu_drop.S  Cluster faults cutting a vector and meeting a push
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    CAUSE_ILLEGAL,  2
        .equ    STATUS_REFUSED, 0x11
        .equ    DELAY_TURNS,    50
        .equ    THR_WORD,       (OP_THR << 25) | (11 << 20) | (10 << 15) | 0x0b
        .equ    CFG_A0_WORD,    (CFG_A0 << 25) | (30 << 15) | (1 << 12) | 0x0b

# Nine one-cycle instructions, so that the next one is in execute in the
# fault cycle of a refused first store pushed right before them
        .macro  FAULT_CYCLE_PAD
        .rept   9
        nop
        .endr
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0

        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU

# A bank taken from the cluster in mid-vector. Results after the fault
# cycle must not reach bank 1.
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        li      a0, 4096
        li      a1, 3000
cut_op:
        VALU    OP_THR, LM_ONE
        li      t2, DELAY_TURNS
1:      addi    t2, t2, -1
        bnez    t2, 1b
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_ALU, MBP_OWNER_DMA

        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
1:      lw      t1, 0(t0)
        andi    t2, t1, MBP_VSEQ_STATUS_FAULT
        beqz    t2, 1b
        EXPECT  t1, STATUS_REFUSED, 3
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VALU_BASE)
        lw      t1, 0(t0)
        la      t2, cut_op
        EXPECT_REG t1, t2, 4
        li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 5
        li      t0, MBP_VSEQ_CTRL(MBP_VALU_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU

# Operation pushed in the fault cycle of a refused store. The short
# operation that makes the refusal retires in that cycle.
        VCFG    CFG_S0, DESC0(0, 6, LINEAR, 1)
        li      a0, 8
        la      s3, op_drop_done
        VALU    OP_THR, LM_ONE
        FAULT_CYCLE_PAD
op_dropped:
        VALU    OP_THR, LM_ONE
        li      a0, 6
        j       mbp_exit
op_drop_done:
        EXPECT  s4, CAUSE_ILLEGAL, 7
        la      t2, op_dropped
        EXPECT_REG s7, t2, 8
        EXPECT  s9, THR_WORD, 9

# Configuration write pushed in the fault cycle. The operation after the
# clear must still read bank 0.
        li      a0, 8
        li      t5, DESC0(0, 3, LINEAR, 1)
        la      s3, cfg_drop_done
        VALU    OP_THR, LM_ONE
        FAULT_CYCLE_PAD
cfg_dropped:
        .insn r 0x0b, 1, CFG_A0, x0, t5, x0
        li      a0, 10
        j       mbp_exit
cfg_drop_done:
        EXPECT  s4, CAUSE_ILLEGAL, 11
        la      t2, cfg_dropped
        EXPECT_REG s7, t2, 12
        EXPECT  s9, CFG_A0_WORD, 13

        VCFG    CFG_S0, DESC0(2048, 1, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VALU    OP_THR, LM_ONE
        WAIT_RETIRED 3

# Results out
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 14
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 15
        li      a0, 1
        j       mbp_exit

# ============================================================================
# Trap handler
# ============================================================================

# Record cause, PC and value, clear the fault and resume at s3
handler:
        csrr    s4, mcause
        csrr    s7, mepc
        csrr    s9, mtval
        li      t0, MBP_VSEQ_CTRL(MBP_VALU_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        csrw    mepc, s3
        mret
