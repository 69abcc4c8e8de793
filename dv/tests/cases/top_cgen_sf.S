# ============================================================================
# top_cgen_sf.S  Log2 SF fields outside the OVSF range
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            10
        .equ    LENGTH,         512

        .text
        .globl  main
main:
        mv      s0, ra

# Samples into bank 0, filler in the result banks 2 and 3
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_DMA, MBP_OWNER_ALU

# Each context holds one field value (0, 1 and 10 to 15) and a chip
# counter that wraps within the vector
        CONTEXT 0, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(0x1FF, 0, 17), CG_OVSF
        CONTEXT 1, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(0x155, 1, 5), CG_OVSF
        CONTEXT 2, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(0x1FF, 10, 0), CG_OVSF
        CONTEXT 3, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(0x0AB, 11, 300), CG_OVSF
        CONTEXT 4, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(0x1C3, 12, 511), CG_OVSF
        CONTEXT 5, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(0x1FF, 13, 100), CG_OVSF
        CONTEXT 6, 0, 0, 0, 0, 0, 0, 0, 0, OVSF_WORD(0x17F, 14, 7), CG_OVSF
        CONTEXT 7, 0x41, 0x402, 0x55, 0x3A5, 0x41, 0x402, 0x7, 0x100, OVSF_WORD(0x1FF, 15, 256), CG_GOLD + CG_OVSF

# Field read-back of every context
        li      s1, 0
        li      s9, MBP_CGEN_CTX(0)
1:      lw      t1, 0x20(s9)
        add     s1, s1, t1
        addi    s9, s9, 64
        li      t0, MBP_CGEN_CTX(8)
        bne     s9, t0, 1b

# DESCR of each context alone, so every chip is seen in its own output
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, LENGTH
        li      a1, 0
        li      s2, 0
        li      s3, 8
2:      .insn r 0x0b, 1, CFG_CTXBASE, x0, s2, x0
        slli    t2, s2, 9
        li      t1, 2 << 12
        or      t2, t2, t1
        li      t1, 1 << 18
        or      t2, t2, t1
        .insn r 0x0b, 1, CFG_S0, x0, t2, x0
        VALU    OP_DESCR, LM_ONE + CS_CTXB
        addi    s2, s2, 1
        bne     s2, s3, 2b

# CORR over all eight at once into bank 3, then the same with the fields
# rewritten to 1 and 0 while the vector runs
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        VCFG    CFG_POST, POST(8, 2)
        li      a0, 1024
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        VCFG    CFG_S0, DESC0(1024, 3, LINEAR, 1)
        li      a0, 2048
        VALU    OP_CORR, LM_ONE + CS_CTX + CLR
        CGSET   2, 0x20, OVSF_WORD(0x1FF, 1, 40)
        CGSET   3, 0x20, OVSF_WORD(0x0AB, 0, 41)
        CGSET   4, 0x20, OVSF_WORD(0x1C3, 15, 42)
        li      t0, MBP_CGEN_CTX(4)
        lw      s4, 0x20(t0)
        lw      s5, 0x20(t0)
        lw      s6, 0x20(t0)
        lw      s7, 0x20(t0)

# Counters and fields after the last step
        WAIT_RETIRED OPS
        li      s1, 0
        li      s9, MBP_CGEN_CTX(0)
3:      lw      t1, 0x20(s9)
        add     s1, s1, t1
        addi    s9, s9, 64
        li      t0, MBP_CGEN_CTX(8)
        bne     s9, t0, 3b

        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        mv      ra, s0
        ret
