# ============================================================================
# top_mac_fault.S  MAC cluster faults, drops, clears and a faulted poll
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    MIE_MAC_FAULT,  0x00020000
        .equ    MSTATUS_MIE,    0x8
        .equ    CAUSE_ILLEGAL,  2
        .equ    CAUSE_MAC,      0x80000011
        .equ    STATUS_REFUSED, 0x11
        .equ    STATUS_CONFIG,  0x21
        .equ    GLB_MAC_FAULT,  0x4

        .text
        .globl  main
main:
        mv      s0, ra
        la      t0, handler
        csrw    mtvec, t0
        OWN_BANKS MBP_OWN_CLAIM, 0, 2, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 2, MBP_OWNER_DMA, MBP_OWNER_MAC

# Refused read behind a long CMAC, four operations queued and one waiting.
# The fault comes before the CMAC's retire cycle, so it does not retire.
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        li      a0, 4096
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR
        VMCFG   CFG_A0, DESC0(0, 6, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 64
        la      s3, queue_fault_done
queue_fault_op:
        VMAC    MOP_CMUL, 0
        VMAC    MOP_CMUL, 0
        VMAC    MOP_CMUL, 0
        VMAC    MOP_CMUL, 0
        VMAC    MOP_CMUL, 0
        VMAC    MOP_CMUL, 0
        li      a0, 7
        j       mbp_exit

queue_fault_done:
        EXPECT  s4, CAUSE_ILLEGAL, 8
        EXPECT  s5, STATUS_REFUSED, 9
        EXPECT  s8, GLB_MAC_FAULT, 10
        la      t6, queue_fault_op
        EXPECT_REG s6, t6, 11
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 12
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 13
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 14

# A push in the fault cycle of a refused read is dropped and traps
        VMCFG   CFG_A0, DESC0(0, 6, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 8
        la      s3, drop_done
drop_op:
        VMAC    MOP_CMUL, 0
        VMAC    MOP_CMUL, 0
        VMAC    MOP_CMUL, 0
        VMAC    MOP_CMUL, 0
drop_push:
        VMAC    MOP_CMUL, 0
        li      a0, 15
        j       mbp_exit
drop_done:
        EXPECT  s4, CAUSE_ILLEGAL, 16
        la      t6, drop_op
        EXPECT_REG s6, t6, 17

# Configuration errors taken as interrupts: a stage above 9, then a
# butterfly B stream at rate 1
        li      t0, MIE_MAC_FAULT
        csrs    mie, t0
        csrsi   mstatus, MSTATUS_MIE
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 16
        li      a1, BFLY_OPERAND(10, 0)
        la      s3, stage_done
stage_op:
        VMAC    MOP_BFLY, 0
1:      j       1b
stage_done:
        EXPECT  s4, CAUSE_MAC, 18
        EXPECT  s5, STATUS_CONFIG, 19
        la      t6, stage_op
        EXPECT_REG s6, t6, 20
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 4)
        li      a1, BFLY_OPERAND(2, 0)
        la      s3, rate_done
rate_op:
        VMAC    MOP_BFLY, 0
1:      j       1b
rate_done:
        EXPECT  s5, STATUS_CONFIG, 21
        la      t6, rate_op
        EXPECT_REG s6, t6, 22

# Refused store while the program polls the retire counter
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        li      a0, 1000
        li      a1, 0
        VMAC    MOP_CMUL, MAC_CONJ
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        li      a0, 64
        la      s3, poll_done
poll_op:
        VMAC    MOP_CMUL, 0
        WAIT_MAC_RETIRED 2
        li      a0, 23
        j       mbp_exit
poll_done:
        csrci   mstatus, MSTATUS_MIE
        EXPECT  s4, CAUSE_MAC, 24
        EXPECT  s5, STATUS_REFUSED, 25
        la      t6, poll_op
        EXPECT_REG s6, t6, 26
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 1, 27

# Dump stream on the A bank with L < P, and a period above 4096: both
# configuration errors
        csrsi   mstatus, MSTATUS_MIE
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(100, 0, LINEAR, 1)
        VMCFG   CFG_POST, POST(16, 0)
        li      a0, 8
        li      a1, 0
        la      s3, short_done
short_op:
        VMAC    MOP_CMAC, 0
1:      j       1b
short_done:
        EXPECT  s5, STATUS_CONFIG, 28
        la      t6, short_op
        EXPECT_REG s6, t6, 29
        VMCFG   CFG_S0, DESC0(100, 2, LINEAR, 1)
        VMCFG   CFG_POST, POST(4097, 0)
        la      s3, period_done
period_op:
        VMAC    MOP_MAG2, 0
1:      j       1b
period_done:
        EXPECT  s5, STATUS_CONFIG, 30
        la      t6, period_op
        EXPECT_REG s6, t6, 31
        csrci   mstatus, MSTATUS_MIE
        VMCFG   CFG_POST, POST(0, 0)

# Illegal encodings: product shifts above 4 for CMAC and MAG2 only, modifier
# bits 4:2, a configuration index above 6, funct3 2
        la      s3, shift_done
        li      a1, 5
shift_op:
        VMAC    MOP_CMAC, 0
        li      a0, 32
        j       mbp_exit
shift_done:
        EXPECT  s4, CAUSE_ILLEGAL, 33
        la      t6, shift_op
        EXPECT_REG s7, t6, 34
        la      s3, mag_done
        li      a1, 7
        VMAC    MOP_MAG2, 0
        li      a0, 35
        j       mbp_exit
mag_done:
        EXPECT  s4, CAUSE_ILLEGAL, 36
        VMAC    MOP_SEARCH, 0
        VMAC    MOP_COPY, 0
        la      s3, mods_done
        li      a1, 0
        VMAC    MOP_CMUL, 4
        li      a0, 37
        j       mbp_exit
mods_done:
        EXPECT  s4, CAUSE_ILLEGAL, 38
        la      s3, index_done
        .insn r 0x2b, 1, 7, x0, a1, x0
        li      a0, 39
        j       mbp_exit
index_done:
        EXPECT  s4, CAUSE_ILLEGAL, 40
        la      s3, funct3_done
        .insn r 0x2b, 2, 0, x0, a0, a1
        li      a0, 41
        j       mbp_exit
funct3_done:
        EXPECT  s4, CAUSE_ILLEGAL, 42
        WAIT_MAC_RETIRED 3
        li      t0, MBP_EVT_IRQ_STATUS
        lw      t1, 0(t0)
        andi    t1, t1, MBP_IRQ_MAC_FAULT
        EXPECT  t1, MBP_IRQ_MAC_FAULT, 43

# A refused S step and a refused A step in one cycle: the COPY starts right
# after the CMUL's seventh and last read, so its first read meets the CMUL's
# first store. The fault PC is the CMUL's, the older operation.
        csrsi   mstatus, MSTATUS_MIE
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 7, LINEAR, 1)
        li      a0, 28
        li      a1, 0
        la      s3, both_done
both_op:
        VMAC    MOP_CMUL, 0
        VMCFG   CFG_A0, DESC0(0, 6, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        VMAC    MOP_COPY, 0
1:      j       1b
both_done:
        csrci   mstatus, MSTATUS_MIE
        EXPECT  s5, STATUS_REFUSED, 44
        la      t6, both_op
        EXPECT_REG s6, t6, 45

# Results out
        li      t0, MBP_GLB_STATUS
        lw      t1, 0(t0)
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_MAC, MBP_OWNER_DMA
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
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      s5, 0(t0)
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      s6, 0(t0)
        li      t0, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        csrw    mepc, s3
        mret
