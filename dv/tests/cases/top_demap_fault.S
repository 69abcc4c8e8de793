# ============================================================================
# top_demap_fault.S  DEMAP configuration errors and refused steps
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    MOP_DEMAP,      MBP_MAC_DEMAP
        .equ    CFG_DSCALE,     MBP_VCFG_DEMAP_SCALE
        .equ    CFG_DWEIGHT,    MBP_VCFG_DEMAP_WEIGHT
        .equ    BPSK,           MBP_DEMAP_BPSK
        .equ    QPSK,           MBP_DEMAP_QPSK
        .equ    QAM16,          MBP_DEMAP_QAM16
        .equ    QAM64,          MBP_DEMAP_QAM64
        .equ    WCONST,         MBP_DEMAP_WCONST

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    MIE_MAC_FAULT,  0x00020000
        .equ    MSTATUS_MIE,    0x8
        .equ    CAUSE_MAC,      0x80000011
        .equ    STATUS_REFUSED, 0x11
        .equ    STATUS_CONFIG,  0x21

        .set    case, 0

# A DEMAP with a configuration error, taken as the MAC fault interrupt: the
# cause, the CONFIG status and the operation's PC, then on at s3. Its S
# stream points at 64 x case in bank 2, which must keep its contents.
        .macro  CONFIG_FAULT operand, code
        li      a0, 16
        li      a1, \operand
        la      s3, .Lconfig_done\@
.Lconfig_op\@:
        VMAC    MOP_DEMAP, 0
1:      j       1b
.Lconfig_done\@:
        EXPECT  s4, CAUSE_MAC, \code
        EXPECT  s5, STATUS_CONFIG, \code + 1
        la      t6, .Lconfig_op\@
        EXPECT_REG s6, t6, \code + 2
        .set    case, case + 1
        .endm

# Streams of a correct DEMAP of case: symbols from bank 0, weights from
# bank 1, words into bank 2 at 64 x case
        .macro  DEMAP_STREAMS
        VMCFG   CFG_A0, DESC0(16 * case, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(16 * case, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(64 * case, 2, LINEAR, 1)
        .endm

# A correct DEMAP of 16 symbols, to the end
        .macro  DEMAP_RUNS operand
        li      a0, 16
        li      a1, \operand
        VMAC    MOP_DEMAP, 0
        addi    s11, s11, 1
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
.Lruns_wait\@:
        lw      t1, 0(t0)
        bltu    t1, s11, .Lruns_wait\@
        .set    case, case + 1
        .endm

# A bank taken from the MAC cluster after delay loop turns of a DEMAP of
# 256 symbols into bank 3 at offset. The stores presented up to the fault
# land, the rest and the open word are dropped, and the DEMAP does not
# retire.
        .macro  TAKEN_CASE bank, operand, offset, delay, code
        li      t0, DESC0(\offset, 3, LINEAR, 1)
        VMCFGR  CFG_S0, t0
        li      a0, 256
        li      a1, \operand
        la      s3, .Ltaken_done\@
.Ltaken_op\@:
        VMAC    MOP_DEMAP, 0
        li      t0, \delay
1:      addi    t0, t0, -1
        bnez    t0, 1b
        OWN     MBP_OWN_TRANSFER, \bank, MBP_OWNER_MAC, MBP_OWNER_DMA
1:      j       1b
.Ltaken_done\@:
        EXPECT  s4, CAUSE_MAC, \code
        EXPECT  s5, STATUS_REFUSED, \code + 1
        la      t6, .Ltaken_op\@
        EXPECT_REG s6, t6, \code + 2
        OWN     MBP_OWN_TRANSFER, \bank, MBP_OWNER_DMA, MBP_OWNER_MAC
        .endm

# A DEMAP of 64 16QAM symbols into bank 7 at 64 x out with a CMAC queued
# behind it, which rule 5 holds for its last cycles. Bank 7 is lent to the
# DMA for two cycles after nops, so that one or two stores are refused and
# the fault comes before, during or after the hold. A held CMAC is emptied
# with the queue and adds nothing, a started one keeps the updates of its
# presented steps. A CMAC with a dump then shows the accumulators in bank 6
# at offset out.
        .macro  HOLD_CASE nops, out
        VMCFGR  CFG_A0, s7
        VMCFGR  CFG_B0, s8
        VMCFGR  CFG_POST, x0
        li      a0, 4
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR
        addi    s11, s11, 1
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
1:      lw      t1, 0(t0)
        bltu    t1, s11, 1b

        li      s4, DESC0(64 * \out, 7, LINEAR, 1)
        li      s5, DESC0(16 * \out, 0, LINEAR, 1)
        li      a0, 64
        li      a1, QAM16 | WCONST
        li      a2, 4
        li      a3, 0
        li      t0, MBP_XBAR_OWN_CMD
        li      t1, MBP_OWN_CMD(MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA)
        li      t2, MBP_OWN_CMD(MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC)
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_S0, s4
        VMAC    MOP_DEMAP, 0
        VMCFGR  CFG_A0, s7
        VMCFGR  CFG_B0, s8
        VMACR   MOP_CMAC, 0
        .rept   \nops
        nop
        .endr
        sw      t1, 0(t0)
        nop
        sw      t2, 0(t0)
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
1:      lw      t1, 0(t0)
        andi    t1, t1, 1
        beqz    t1, 1b
        lw      t1, 0(t0)
        EXPECT  t1, STATUS_REFUSED, 0x300 + \out
        MAC_CLEAR_REVEAL 6, \out
        .endm

# ============================================================================
# Program
# ============================================================================

        .text
        .globl  main
main:
        mv      s0, ra
        la      t0, handler
        csrw    mtvec, t0
        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 7, MBP_OWNER_DMA, MBP_OWNER_MAC
        li      t0, MIE_MAC_FAULT
        csrs    mie, t0
        csrsi   mstatus, MSTATUS_MIE
        li      s11, 0

# An amplitude of 0: the value after the reset, with a constant weight and
# with weights from B, then written with a nonzero shift
        DEMAP_STREAMS
        CONFIG_FAULT QAM16 | WCONST, 0x10
        CONFIG_FAULT QPSK, 0x13
        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(0, 7)
        VMCFG   CFG_DWEIGHT, 300
        CONFIG_FAULT QAM64 | WCONST, 0x16
        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(2000, 16)

# S streams that are not LINEAR or CIRC with stride 1
        VMCFG   CFG_S0, DESC0(64 * case, 2, BITREV, 1)
        VMCFG   CFG_S1, DESC1_BITREV(4)
        CONFIG_FAULT QPSK | WCONST, 0x20
        VMCFG   CFG_S0, DESC0_PAIRED(64 * case, 2)
        VMCFG   CFG_S1, DESC1_PAIRED(2)
        CONFIG_FAULT QAM16 | WCONST, 0x23
        VMCFG   CFG_S0, DESC0(64 * case, 2, LINEAR, 2)
        CONFIG_FAULT BPSK | WCONST, 0x26
        VMCFG   CFG_S0, DESC0(64 * case + 32, 2, LINEAR, -1)
        CONFIG_FAULT QAM64 | WCONST, 0x29
        VMCFG   CFG_S0, DESC0(64 * case, 2, CIRC, 2)
        VMCFG   CFG_S1, DESC1_CIRC(64 * case, 64)
        CONFIG_FAULT QAM16, 0x2C

# A PAIRED A stream, a PAIRED B stream that supplies the weights, a dump
# period above 4096, and streams sharing a bank
        VMCFG   CFG_S0, DESC0(64 * case, 2, LINEAR, 1)
        VMCFG   CFG_A0, DESC0_PAIRED(16 * case, 0)
        VMCFG   CFG_A1, DESC1_PAIRED(2)
        CONFIG_FAULT QPSK | WCONST, 0x30
        VMCFG   CFG_S0, DESC0(64 * case, 2, LINEAR, 1)
        VMCFG   CFG_A0, DESC0(16 * case, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0_PAIRED(16 * case, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(3)
        CONFIG_FAULT QAM64, 0x33
        VMCFG   CFG_S0, DESC0(64 * case, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(16 * case, 1, LINEAR, 1)
        VMCFG   CFG_POST, POST(4097, 0)
        CONFIG_FAULT QAM16 | WCONST, 0x36
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_S0, DESC0(64 * case, 2, LINEAR, 1)
        VMCFG   CFG_A0, DESC0(16 * case + 512, 2, LINEAR, 1)
        CONFIG_FAULT QPSK | WCONST, 0x39
        VMCFG   CFG_S0, DESC0(64 * case, 2, LINEAR, 1)
        VMCFG   CFG_A0, DESC0(16 * case, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(16 * case, 0, LINEAR, 1)
        CONFIG_FAULT BPSK, 0x3C
        VMCFG   CFG_S0, DESC0(64 * case, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(16 * case, 2, LINEAR, 1)
        CONFIG_FAULT QAM16, 0x3F

# Nothing retired, and no fault left
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 0x40
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 0x41

# A B stream that does not supply the weight is neither read nor checked:
# PAIRED, on the S bank, on the A bank, and a CIRC stream that breaks its
# rules. A CIRC S stream of stride 1 wraps onto its base.
        VMCFG   CFG_DWEIGHT, 200
        DEMAP_STREAMS
        VMCFG   CFG_B0, DESC0_PAIRED(0, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(2)
        DEMAP_RUNS QAM16 | WCONST
        DEMAP_STREAMS
        VMCFG   CFG_B0, DESC0_PAIRED(0, 2)
        DEMAP_RUNS QAM64 | WCONST
        DEMAP_STREAMS
        VMCFG   CFG_B0, DESC0(0, 0, LINEAR, 1)
        DEMAP_RUNS QPSK | WCONST
        DEMAP_STREAMS
        VMCFG   CFG_B0, DESC0(8, 1, CIRC, 1)
        VMCFG   CFG_B1, DESC1_CIRC(12, 4)
        DEMAP_RUNS BPSK | WCONST
        DEMAP_STREAMS
        VMCFG   CFG_S0, DESC0(64 * case + 20, 2, CIRC, 1)
        VMCFG   CFG_S1, DESC1_CIRC(64 * case, 32)
        DEMAP_RUNS QAM64 | WCONST

# Refused steps in the middle of 64QAM DEMAPs: the A bank, then the B bank
# that supplies the weights, then the S bank
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(1500, 20)
        TAKEN_CASE 0, QAM64 | WCONST, 0, 20, 0x50
        TAKEN_CASE 1, QAM64, 512, 30, 0x53
        TAKEN_CASE 3, QAM16, 1024, 10, 0x56

# Faults around the rule 5 hold, polled with the interrupt off
        csrci   mstatus, MSTATUS_MIE
        li      s7, DESC0(0, 4, LINEAR, 1)
        li      s8, DESC0(0, 5, LINEAR, 1)
        VMCFG   CFG_DSCALE, MBP_DEMAP_SCALE(2000, 16)
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      s11, 0(t0)
        HOLD_CASE 8, 0
        HOLD_CASE 9, 1
        HOLD_CASE 10, 2
        HOLD_CASE 11, 3
        HOLD_CASE 12, 4
        HOLD_CASE 13, 5
        HOLD_CASE 14, 6
        HOLD_CASE 15, 7
        HOLD_CASE 16, 8
        HOLD_CASE 17, 9

# Banks out
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 0x60
        OWN_BANKS MBP_OWN_TRANSFER, 2, 3, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN_BANKS MBP_OWN_TRANSFER, 6, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 0x61
        li      a0, 1
        mv      ra, s0
        ret

# ============================================================================
# Trap handler
# ============================================================================

# Record cause, status and fault PC, clear the fault and resume at s3
handler:
        csrr    s4, mcause
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      s5, 0(t0)
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      s6, 0(t0)
        li      t0, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        csrw    mepc, s3
        mret
