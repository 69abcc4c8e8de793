# ============================================================================
# top_cgen_fault.S  Context advance of a vector cut by a refused step
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    STATUS_REFUSED, 0x11
        .equ    DELAY_TURNS,    40

        .text
        .globl  main
main:
        mv      s0, ra

        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU

        CONTEXT 0, 0x1000004, 0x1000007, 0x1234567, 0x0ABCDEF, 0x1, 0x1, 0x0100401, 0x1040010, 0, CG_GOLD
        CONTEXT 1, 0x20040, 0x20250, 0x1, 0x3FFFF, 0x1, 0x1, 0x8050, 0xFF60, OVSF_WORD(5, 4, 3), CG_GOLD + CG_OVSF + CG_FIB_A + CG_FIB_B

# A CORR with context codes whose A bank is taken in mid-vector, and a DESCR
# queued behind it that the fault drops
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 2, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        li      a0, 2048
        li      a1, 0
cut_op:
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 64
        VALU    OP_DESCR, LM_ONE + CS_CTX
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

# The contexts advanced by the presented steps only
        li      t0, MBP_CGEN_CTX(0)
        lw      s2, 0x08(t0)
        lw      s3, 0x0C(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      s4, 0x08(t0)
        lw      s5, 0x0C(t0)
        lw      s6, 0x20(t0)

# After the clear, the same codes go on from where the cut left them
        li      t0, MBP_VSEQ_CTRL(MBP_VALU_BASE)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(2048, 2, LINEAR, 1)
        li      a0, 256
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        VCFG    CFG_A0, DESC0(500, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 64
        VALU    OP_DESCR, LM_ONE + CS_CTX
        WAIT_RETIRED 2
        li      t0, MBP_CGEN_CTX(0)
        lw      s7, 0x08(t0)
        li      t0, MBP_CGEN_CTX(1)
        lw      s8, 0x20(t0)

        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        mv      ra, s0
        ret
