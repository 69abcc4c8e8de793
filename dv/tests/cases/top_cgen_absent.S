# ============================================================================
# top_cgen_absent.S  Context code sources in a build without the generator
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    CAUSE_ILLEGAL,  2

        .text
        .globl  main
main:
        mv      s0, ra
        la      t0, handler
        csrw    mtvec, t0
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        DMA_RUN 0x1000, 11
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, 16
        li      a1, 0

# Every context code source traps as illegal, INSTR codes run
        la      s3, 1f
trap_ctx:
        VALU    OP_CORR, LM_ONE + CS_CTX
1:      EXPECT  s4, CAUSE_ILLEGAL, 2
        la      t2, trap_ctx
        EXPECT_REG s7, t2, 3
        EXPECT  s9, (OP_CORR << 25) | (11 << 20) | (10 << 15) | ((LM_ONE + CS_CTX) << 7) | 0x0b, 4
        li      s4, 0
        la      s3, 1f
        VALU    OP_DESCR, LM_ONE + CS_CTXB
1:      EXPECT  s4, CAUSE_ILLEGAL, 5
        li      s4, 0
        la      s3, 1f
        VALU    OP_CORR, LM_BCAST + CS_COMP
1:      EXPECT  s4, CAUSE_ILLEGAL, 6
        li      s4, 0
        VALU    OP_CORR, LM_ONE + CS_INSTR + CLR
        WAIT_RETIRED 1
        EXPECT  s4, 0, 7

# The page reads as zero and ignores writes
        CGSET   3, 0x08, 0x155
        CGSET   3, 0x30, 0x1F
        li      t0, MBP_CGEN_CTX(3)
        lw      t1, 0x08(t0)
        EXPECT  t1, 0, 8
        lw      t1, 0x30(t0)
        EXPECT  t1, 0, 9
        lw      t1, 0x34(t0)
        EXPECT  t1, 0, 10

        li      a0, 1
        mv      ra, s0
        ret

handler:
        csrr    s4, mcause
        csrr    s7, mepc
        csrr    s9, mtval
        csrw    mepc, s3
        mret
