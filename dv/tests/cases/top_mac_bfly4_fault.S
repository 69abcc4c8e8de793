# ============================================================================
# top_mac_bfly4_fault.S  BFLY4 and paired-stream configuration errors, refusals
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    MIE_MAC_FAULT,  0x00020000
        .equ    MSTATUS_MIE,    0x8
        .equ    CAUSE_MAC,      0x80000011
        .equ    STATUS_REFUSED, 0x11
        .equ    STATUS_CONFIG,  0x21

        .text
        .globl  main
main:
        mv      s0, ra
        la      t0, handler
        csrw    mtvec, t0
        OWN_BANKS MBP_OWN_CLAIM, 0, 4, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 4, MBP_OWNER_DMA, MBP_OWNER_MAC
        OWN     MBP_OWN_CLAIM, 6, 0, MBP_OWNER_ALU
        li      t0, MIE_MAC_FAULT
        csrs    mie, t0
        csrsi   mstatus, MSTATUS_MIE

# A configuration error taken as the MAC fault interrupt: the cause, the
# CONFIG status and the operation's PC, then on at s3
        .macro  CONFIG_FAULT code, op, mods=0
        la      s3, .Lconfig_done\@
.Lconfig_op\@:
        VMAC    \op, \mods
1:      j       1b
.Lconfig_done\@:
        EXPECT  s4, CAUSE_MAC, \code
        EXPECT  s5, STATUS_CONFIG, \code + 1
        la      t6, .Lconfig_op\@
        EXPECT_REG s6, t6, \code + 2
        .endm

# Paired streams on operations other than BFLY4: CMUL, COPY and CMAC with a
# paired A, and BFLY with paired A and B as a mixed-radix program that
# rewrote only the bank fields would leave them
        VMCFG   CFG_A0, DESC0_PAIRED(0, 0)
        VMCFG   CFG_A1, DESC1_PAIRED(2)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 8
        li      a1, 0
        CONFIG_FAULT 10, MOP_CMUL
        CONFIG_FAULT 13, MOP_COPY
        CONFIG_FAULT 16, MOP_CMAC
        VMCFG   CFG_B0, DESC0_PAIRED(0, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(2)
        li      a1, BFLY_OPERAND(1, 0)
        CONFIG_FAULT 19, MOP_BFLY

# BFLY4 errors one at a time from a correct setup: J of 4 against 8, log2 J
# of 1 and 12, an odd length, stage 9, an S stream of stride 2, a paired S
# stream, a linear A stream, a linear B stream and S on the A bank
        VMCFG   CFG_B1, DESC1_PAIRED(3)
        li      a0, 4
        li      a1, BFLY_OPERAND(8, 0)
        CONFIG_FAULT 22, MOP_BFLY4
        VMCFG   CFG_A1, DESC1_PAIRED(1)
        VMCFG   CFG_B1, DESC1_PAIRED(1)
        CONFIG_FAULT 25, MOP_BFLY4
        VMCFG   CFG_A1, DESC1_PAIRED(12)
        VMCFG   CFG_B1, DESC1_PAIRED(12)
        CONFIG_FAULT 28, MOP_BFLY4, MAC_CONJ
        VMCFG   CFG_A1, DESC1_PAIRED(2)
        VMCFG   CFG_B1, DESC1_PAIRED(2)
        li      a0, 3
        CONFIG_FAULT 31, MOP_BFLY4
        li      a0, 4
        li      a1, BFLY_OPERAND(9, 0)
        CONFIG_FAULT 34, MOP_BFLY4
        li      a1, BFLY_OPERAND(8, 0)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 2)
        CONFIG_FAULT 37, MOP_BFLY4
        VMCFG   CFG_S0, DESC0_PAIRED(0, 2)
        VMCFG   CFG_S1, DESC1_PAIRED(2)
        CONFIG_FAULT 40, MOP_BFLY4
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        CONFIG_FAULT 43, MOP_BFLY4
        VMCFG   CFG_A0, DESC0_PAIRED(0, 0)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        CONFIG_FAULT 66, MOP_BFLY4
        VMCFG   CFG_B0, DESC0_PAIRED(0, 1)
        VMCFG   CFG_S0, DESC0(64, 0, LINEAR, 1)
        CONFIG_FAULT 46, MOP_BFLY4

# Illegal BFLY4 encodings trap without reaching the cluster: modifier bit
# 2, and a length of 1
        la      s3, mods_done
mods_op:
        VMAC    MOP_BFLY4, 4
        li      a0, 60
        j       mbp_exit
mods_done:
        EXPECT  s4, 2, 61
        la      t6, mods_op
        EXPECT_REG s7, t6, 62
        li      a0, 1
        la      s3, length_done
length_op:
        VMAC    MOP_BFLY4, 0
        li      a0, 63
        j       mbp_exit
length_done:
        EXPECT  s4, 2, 64
        la      t6, length_op
        EXPECT_REG s7, t6, 65
        li      a0, 4

# The correct setup runs, so only the setups above were refused. Its
# results go above the offsets that the refused operations would have
# written.
        VMCFG   CFG_S0, DESC0(512, 2, LINEAR, 1)
        VMAC    MOP_BFLY4, 0
        WAIT_MAC_RETIRED 1

# A paired A stream on an ALU ADD is a configuration error of the ALU cluster
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 49
        VCFG    CFG_A0, DESC0_PAIRED(0, 6)
        VCFG    CFG_A1, DESC1_PAIRED(2)
        VCFG    CFG_B0, DESC0(16, 6, LINEAR, 1)
        VCFG    CFG_S0, DESC0(32, 6, LINEAR, 1)
        li      a0, 8
        li      a1, 0
alu_op:
        VALU    OP_ADD, LM_OPND
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
1:      lw      t1, 0(t0)
        andi    t2, t1, 1
        beqz    t2, 1b
        EXPECT  t1, STATUS_CONFIG, 50
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VALU_BASE)
        lw      t1, 0(t0)
        la      t6, alu_op
        EXPECT_REG t1, t6, 51
        li      t0, MBP_VSEQ_CTRL(MBP_VALU_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)

# Refused steps in the middle of a 1024-point BFLY4 stage operation: the B
# bank taken by the DMA, then the S bank. Stores presented up to the fault
# cycle land, and the BFLY4 does not retire.
        VMCFG   CFG_A0, DESC0_PAIRED(0, 0)
        VMCFG   CFG_A1, DESC1_PAIRED(8)
        VMCFG   CFG_B0, DESC0_PAIRED(0, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(8)
        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 128
        li      a1, BFLY_OPERAND(4, 0)
        la      s3, b_taken_done
b_taken_op:
        VMAC    MOP_BFLY4, 0
        li      t0, 20
1:      addi    t0, t0, -1
        bnez    t0, 1b
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_MAC, MBP_OWNER_DMA
1:      j       1b
b_taken_done:
        EXPECT  s4, CAUSE_MAC, 52
        EXPECT  s5, STATUS_REFUSED, 53
        la      t6, b_taken_op
        EXPECT_REG s6, t6, 54
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_DMA, MBP_OWNER_MAC

        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        li      a1, BFLY_OPERAND(6, 64)
        la      s3, s_taken_done
s_taken_op:
        VMAC    MOP_BFLY4, MAC_CONJ
        li      t0, 30
1:      addi    t0, t0, -1
        bnez    t0, 1b
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
1:      j       1b
s_taken_done:
        EXPECT  s4, CAUSE_MAC, 55
        EXPECT  s5, STATUS_REFUSED, 56
        la      t6, s_taken_op
        EXPECT_REG s6, t6, 57

# Results out: one retire, and the write counts of the S banks
        csrci   mstatus, MSTATUS_MIE
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 1, 58
        li      t0, MBP_XBAR_WR_COUNT(2)
        lw      s9, 0(t0)
        li      t0, MBP_XBAR_WR_COUNT(3)
        lw      s10, 0(t0)
        li      t0, MBP_XBAR_WR_COUNT(4)
        lw      s11, 0(t0)
        OWN_BANKS MBP_OWN_TRANSFER, 2, 3, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 59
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
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      s5, 0(t0)
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      s6, 0(t0)
        li      t0, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        csrw    mepc, s3
        mret
