# ============================================================================
# top_demap_mods.S  DEMAP modifier bits: CONJ, CLR and illegal bits
# ============================================================================

#include "top_demap_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    CAUSE_ILLEGAL,  2
        .equ    DUMP_SHIFT,     10
        .equ    DUMP_MAX,       686161076
        .equ    OPS_BEFORE,     17
        .equ    OPS,            18

# DEMAP of length symbols with modifier bits mods
        .macro  DEMAP_MODS length, operand, mods
        li      a0, \length
        li      a1, \operand
        VMAC    MOP_DEMAP, \mods
        .endm

# A DEMAP with mods must trap as illegal at its own PC, with the
# instruction in mtval; codes code to code+3
        .macro  DEMAP_ILLEGAL length, operand, mods, code
        li      a0, \length
        li      a1, \operand
        la      s3, .Lillegal_done\@
        li      s4, 0
.Lillegal_op\@:
        VMAC    MOP_DEMAP, \mods
        li      a0, \code
        j       mbp_exit
.Lillegal_done\@:
        EXPECT  s4, CAUSE_ILLEGAL, \code + 1
        la      t6, .Lillegal_op\@
        EXPECT_REG s7, t6, \code + 2
        EXPECT  s5, (MOP_DEMAP << 25) | (11 << 20) | (10 << 15) | ((\mods) << 7) | 0x2b, \code + 3
        .endm

        .text
        .globl  main
main:
        mv      s0, ra
        la      t0, handler
        csrw    mtvec, t0

# Inputs, zeros and fill pattern in
        OWN_BANKS MBP_OWN_CLAIM, 0, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 5, MBP_OWNER_DMA, MBP_OWNER_MAC

# ============================================================================
# CONJ and CLR on every constellation
# ============================================================================

# BPSK, CONJ, weights from B
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 15
        DEMAP_MODS 13, BPSK, MAC_CONJ

# BPSK, CLR, constant weight
        VMCFG   CFG_A0, DESC0(16, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(8, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 19
        DEMAP_WEIGHT 2500
        DEMAP_MODS 22, BPSK | WCONST, MAC_CLR

# BPSK, CONJ and CLR, weights from B
        VMCFG   CFG_A0, DESC0(40, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(40, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(16, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 17
        DEMAP_MODS 30, BPSK, MAC_CONJ | MAC_CLR

# QPSK, CONJ, weights from B
        VMCFG   CFG_A0, DESC0(72, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(72, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(28, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 17
        DEMAP_MODS 15, QPSK, MAC_CONJ

# QPSK, CLR, constant weight
        VMCFG   CFG_A0, DESC0(88, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(40, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 16
        DEMAP_WEIGHT 900
        DEMAP_MODS 18, QPSK | WCONST, MAC_CLR

# QPSK, CONJ and CLR, weights from B
        VMCFG   CFG_A0, DESC0(108, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(108, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(52, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 17
        DEMAP_MODS 25, QPSK, MAC_CONJ | MAC_CLR

# 16QAM, CONJ, weights from B
        VMCFG   CFG_A0, DESC0(136, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(136, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(68, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 17
        DEMAP_MODS 11, QAM16, MAC_CONJ

# 16QAM, CLR, constant weight
        VMCFG   CFG_A0, DESC0(148, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(80, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 18
        DEMAP_WEIGHT 3000
        DEMAP_MODS 20, QAM16 | WCONST, MAC_CLR

# 16QAM, CONJ and CLR, weights from B
        VMCFG   CFG_A0, DESC0(168, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(168, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(104, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 16
        DEMAP_MODS 17, QAM16, MAC_CONJ | MAC_CLR

# 64QAM, CONJ, weights from B
        VMCFG   CFG_A0, DESC0(188, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(188, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(124, 4, LINEAR, 1)
        DEMAP_SCALE 1000, 17
        DEMAP_MODS 9, QAM64, MAC_CONJ

# 64QAM, CLR, constant weight
        VMCFG   CFG_A0, DESC0(200, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(140, 4, LINEAR, 1)
        DEMAP_SCALE 1000, 16
        DEMAP_WEIGHT 1200
        DEMAP_MODS 14, QAM64 | WCONST, MAC_CLR

# 64QAM, CONJ and CLR, weights from B
        VMCFG   CFG_A0, DESC0(216, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(216, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(164, 4, LINEAR, 1)
        DEMAP_SCALE 1000, 16
        DEMAP_MODS 19, QAM64, MAC_CONJ | MAC_CLR

# ============================================================================
# Accumulators kept across a DEMAP with CLR
# ============================================================================

# CMAC of elements 0 to 7, cleared first, no dump
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_A0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 3, LINEAR, 1)
        li      a0, 8
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR

# Two DEMAPs with CLR while a dump period is set
        VMCFG   CFG_POST, POST(8, DUMP_SHIFT)
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(196, 4, LINEAR, 1)
        DEMAP_SCALE 2000, 17
        DEMAP_MODS 24, QAM16, MAC_CLR
        VMCFG   CFG_A0, DESC0(240, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(224, 4, LINEAR, 1)
        DEMAP_SCALE 1000, 15
        DEMAP_WEIGHT 700
        DEMAP_MODS 10, QAM64 | WCONST, MAC_CONJ | MAC_CLR

# CMAC of elements 8 to 15; its dump holds the sum of all 16 products
        VMCFG   CFG_A0, DESC0(8, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(8, 3, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        li      a0, 8
        li      a1, 0
        VMAC    MOP_CMAC, 0

# SEARCH over the dump and a zero word gives its squared magnitude at index 0
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_A0, DESC0(0, 5, LINEAR, 1)
        li      a0, 2
        li      a1, 0
        VMAC    MOP_SEARCH, 0
        MAC_SETTLE OPS_BEFORE, 3
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        EXPECT  t1, DUMP_MAX, 4
        li      t0, MBP_VMAC_RES_INDEX
        lw      t1, 0(t0)
        EXPECT  t1, 0, 5

# ============================================================================
# Modifier bits 4:2 trap
# ============================================================================

# An S stream over fill words, so a DEMAP that ran would show in bank 4
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(600, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 16
        DEMAP_ILLEGAL 8, BPSK, 4, 0x10
        DEMAP_ILLEGAL 8, QPSK, 8, 0x14
        DEMAP_ILLEGAL 8, QAM16, 16, 0x18
        DEMAP_ILLEGAL 8, QAM64, 4 | MAC_CLR, 0x1C
        DEMAP_ILLEGAL 8, QPSK | WCONST, 8 | MAC_CONJ, 0x20
        DEMAP_ILLEGAL 8, QAM16, 31, 0x24

# Nothing entered the queue, and the cluster has not faulted
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        andi    t1, t1, MBP_VSEQ_STATUS_FAULT
        EXPECT  t1, 0, 6
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS_BEFORE, 7

# QPSK, no modifiers, after the traps
        VMCFG   CFG_S0, DESC0(244, 4, LINEAR, 1)
        DEMAP_SCALE 4000, 17
        DEMAP_WEIGHT 1000
        DEMAP_MODS 8, QPSK | WCONST, 0

# Results out
        MAC_SETTLE OPS, 8
        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 9
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS, 10
        li      a0, 1
        mv      ra, s0
        ret

# Record cause, PC and instruction, resume at s3
handler:
        csrr    s4, mcause
        csrr    s7, mepc
        csrr    s5, mtval
        csrw    mepc, s3
        mret
