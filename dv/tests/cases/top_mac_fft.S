# ============================================================================
# top_mac_fft.S  Eight 1024-point transforms on the butterflies
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    TRANSFORMS,     8
        .equ    STAGES,         10
        .equ    HALF,           512
        .equ    QUARTER,        256
        .equ    OPS,            TRANSFORMS * (2 * STAGES + 2)
        .equ    STRIDE_ONE,     1 << 18
        .equ    STRIDE_TWO,     2 << 18

# MAC configuration write of a register value
        .macro  VMCFGR index, reg
        .insn r 0x2b, 1, \index, x0, \reg, x0
        .endm

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 5, MBP_OWNER_DMA, MBP_OWNER_MAC
        li      s7, QUARTER
        li      s8, STAGES
        li      s9, STRIDE_ONE

# Transform t works on offsets 512t to 512t+511 of banks 0 to 3
        li      s1, 0
transform:
        slli    s2, s1, 9
        li      s3, 0
        li      s4, 0

# Stage s reads banks s4 and s4+1 and writes banks 2-s4 and 3-s4
stage:
        slli    t3, s4, 12
        or      t3, t3, s2
        or      t3, t3, s9
        li      t4, 1 << 12
        add     t4, t3, t4
        xori    t6, s4, 2
        slli    t6, t6, 12
        or      t6, t6, s2
        or      t6, t6, s9

        VMCFGR  CFG_A0, t3
        VMCFGR  CFG_B0, t4
        VMCFGR  CFG_S0, t6
        li      a0, QUARTER
        mv      a1, s3
        VMAC    MOP_BFLY, 0

        add     t3, t3, s7
        add     t4, t4, s7
        li      t5, 1 << 12
        add     t6, t6, t5
        VMCFGR  CFG_A0, t3
        VMCFGR  CFG_B0, t4
        VMCFGR  CFG_S0, t6
        slli    a1, s7, 16
        or      a1, a1, s3
        VMAC    MOP_BFLY, 0

        xori    s4, s4, 2
        addi    s3, s3, 1
        bltu    s3, s8, stage

# Reorder from banks 0 and 1 into bank 4 + t/4, offset 1024 (t mod 4)
        li      t3, BITREV << 16
        or      t3, t3, s2
        srli    t6, s1, 2
        addi    t6, t6, 4
        slli    t6, t6, 12
        andi    t5, s1, 3
        slli    t5, t5, 10
        or      t6, t6, t5
        li      t5, STRIDE_TWO
        or      t6, t6, t5
        VMCFGR  CFG_A0, t3
        VMCFG   CFG_A1, DESC1_BITREV(9)
        VMCFGR  CFG_S0, t6
        li      a0, HALF
        VMAC    MOP_COPY, 0
        li      t5, 1 << 12
        or      t3, t3, t5
        addi    t6, t6, 1
        VMCFGR  CFG_A0, t3
        VMCFGR  CFG_S0, t6
        VMAC    MOP_COPY, 0

        addi    s1, s1, 1
        li      t5, TRANSFORMS
        bltu    s1, t5, transform

# Results out
        WAIT_MAC_RETIRED OPS
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 3
        OWN_BANKS MBP_OWN_TRANSFER, 4, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 4
        li      a0, 1
        mv      ra, s0
        ret
