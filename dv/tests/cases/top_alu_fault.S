# ============================================================================
# top_alu_fault.S  Cluster faults with a full queue and during a poll
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    MIE_ALU_FAULT,  0x00010000
        .equ    MSTATUS_MIE,    0x8
        .equ    CAUSE_ILLEGAL,  2
        .equ    CAUSE_ALU,      0x80000010
        .equ    STATUS_REFUSED, 0x11

        .text
        .globl  main
main:
        mv      s0, ra
        la      t0, handler
        csrw    mtvec, t0

        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_ALU

# Refused store with four operations queued and a fifth waiting
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 6, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        la      s3, queue_fault_done
queue_fault_op:
        VALU    OP_THR, LM_ONE
        VALU    OP_THR, LM_ONE
        VALU    OP_THR, LM_ONE
        VALU    OP_THR, LM_ONE
        VALU    OP_THR, LM_ONE
queue_fault_waiting:
        VALU    OP_THR, LM_ONE
        li      a0, 7
        j       mbp_exit

queue_fault_done:
        EXPECT  s4, CAUSE_ILLEGAL, 8
        EXPECT  s5, STATUS_REFUSED, 9
        la      t6, queue_fault_op
        beq     s6, t6, 1f
        li      a0, 10
        j       mbp_exit
1:      la      t6, queue_fault_waiting
        beq     s7, t6, 1f
        li      a0, 11
        j       mbp_exit
1:

# Refused store while the program polls the retire counter
        li      t0, MIE_ALU_FAULT
        csrs    mie, t0
        csrsi   mstatus, MSTATUS_MIE
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        li      a0, 4096
        li      a1, 2000
        VALU    OP_THR, LM_ONE
        VCFG    CFG_S0, DESC0(0, 6, LINEAR, 1)
        li      a0, 64
        la      s3, poll_fault_done
poll_fault_op:
        VALU    OP_THR, LM_ONE
        WAIT_RETIRED 2
        li      a0, 12
        j       mbp_exit

poll_fault_done:
        csrci   mstatus, MSTATUS_MIE
        EXPECT  s4, CAUSE_ALU, 13
        la      t6, poll_fault_op
        beq     s6, t6, 1f
        li      a0, 14
        j       mbp_exit
1:      li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 1, 15

# Rejected ownership command, a precise store access fault
        la      s3, own_fault_done
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        li      a0, 17
        j       mbp_exit
own_fault_done:
        EXPECT  s4, 7, 18
        li      t0, MBP_XBAR_OWN_TABLE
        lw      t1, 0(t0)
        EXPECT  t1, 0x00000311, 19

# The controller may not write GLB_CTRL
        la      s3, glb_fault_done
        li      t0, MBP_GLB_CTRL
        sw      zero, 0(t0)
        li      a0, 20
        j       mbp_exit
glb_fault_done:
        EXPECT  s4, 7, 21

# Transfer right before the instruction that reads the bank
        VCFG    CFG_A0, DESC0(0, 2, LINEAR, 1)
        VCFG    CFG_B0, DESC0(0, 0, LINEAR, 3)
        VCFG    CFG_S0, DESC0(2048, 1, LINEAR, 1)
        li      a0, 100
        li      a1, 1
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        VALU    OP_SUB, LM_OPND
        WAIT_RETIRED 2

# Results out
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 16
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret

# ============================================================================
# Trap handler
# ============================================================================

# Record cause, status and fault PC, clear the fault and resume at s3
handler:
        csrr    s4, mcause
        csrr    s7, mepc
        li      t0, MBP_GLB_STATUS
        lw      s8, 0(t0)
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        lw      s5, 0(t0)
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VALU_BASE)
        lw      s6, 0(t0)
        li      t0, MBP_VSEQ_CTRL(MBP_VALU_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        csrw    mepc, s3
        mret
