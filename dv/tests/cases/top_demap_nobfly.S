# ============================================================================
# top_demap_nobfly.S  DEMAP in the build without the butterfly
# ============================================================================

#include "top_demap_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    CAUSE_ILLEGAL,  2
        .equ    MOP_BFLY4,      MBP_MAC_BFLY4
        .equ    OPS,            4

# A MAC operation with mods must trap as illegal at its own PC, with the
# instruction in mtval; codes code to code+3
        .macro  MAC_ILLEGAL op, mods, code
        la      s3, .Lillegal_done\@
        li      s4, 0
.Lillegal_op\@:
        VMAC    \op, \mods
        li      a0, \code
        j       mbp_exit
.Lillegal_done\@:
        EXPECT  s4, CAUSE_ILLEGAL, \code + 1
        la      t6, .Lillegal_op\@
        EXPECT_REG s7, t6, \code + 2
        EXPECT  s5, ((\op) << 25) | (11 << 20) | (10 << 15) | ((\mods) << 7) | 0x2b, \code + 3
        .endm

        .text
        .globl  main
main:
        mv      s0, ra
        la      t0, handler
        csrw    mtvec, t0
        li      t0, MBP_GLB_BUILD
        lw      t1, 0(t0)
        andi    t1, t1, 4
        EXPECT  t1, 0, 2

# Inputs and fill pattern in
        OWN_BANKS MBP_OWN_CLAIM, 0, 2, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 3
        OWN_BANKS MBP_OWN_TRANSFER, 0, 2, MBP_OWNER_DMA, MBP_OWNER_MAC

# BPSK, weights from B
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        DEMAP_SCALE 3000, 17
        DEMAP   37, BPSK

# QPSK, constant weight, A stride 2
        VMCFG   CFG_A0, DESC0(40, 0, LINEAR, 2)
        VMCFG   CFG_S0, DESC0(12, 2, LINEAR, 1)
        DEMAP_SCALE 3000, 17
        DEMAP_WEIGHT 1800
        DEMAP   26, QPSK | WCONST

# BFLY and BFLY4 trap; their S streams point at fill words of bank 2
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(600, 2, LINEAR, 1)
        li      a0, 16
        li      a1, BFLY_OPERAND(1, 0)
        MAC_ILLEGAL MOP_BFLY, 0, 0x10
        MAC_ILLEGAL MOP_BFLY, MAC_CONJ, 0x14
        VMCFG   CFG_A0, DESC0(0, 0, PAIRED, 0)
        VMCFG   CFG_A1, DESC1_PAIRED(2)
        VMCFG   CFG_B0, DESC0(0, 1, PAIRED, 0)
        VMCFG   CFG_B1, DESC1_PAIRED(2)
        VMCFG   CFG_S0, DESC0(700, 2, LINEAR, 1)
        li      a0, 2
        li      a1, BFLY_OPERAND(0, 0)
        MAC_ILLEGAL MOP_BFLY4, 0, 0x18
        MAC_ILLEGAL MOP_BFLY4, MAC_CONJ, 0x1C

# The cluster has not faulted and nothing of the traps entered the queue
        MAC_SETTLE 2, 4
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 2, 5

# 16QAM, weights from B, stride 4
        VMCFG   CFG_A0, DESC0(100, 0, LINEAR, 4)
        VMCFG   CFG_B0, DESC0(100, 1, LINEAR, 4)
        VMCFG   CFG_S0, DESC0(28, 2, LINEAR, 1)
        DEMAP_SCALE 1500, 16
        DEMAP   21, QAM16

# 64QAM, weights from B
        VMCFG   CFG_A0, DESC0(190, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(190, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(52, 2, LINEAR, 1)
        DEMAP_SCALE 800, 16
        DEMAP   33, QAM64

# Results out
        MAC_SETTLE OPS, 6
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 7
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS, 8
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
