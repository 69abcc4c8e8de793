# ============================================================================
# top_cgen_reset.S  Code contexts across a core reset
# ============================================================================

#include "top_cgen_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    SECOND_RUN,     2
        .equ    RESET_SIGNAL,   0x55

        .text
        .globl  main
main:
        li      t0, MBP_MBX_H2C_MSG(0)
        lw      t1, 0(t0)
        li      t2, SECOND_RUN
        beq     t1, t2, second_run

# First run: contexts set up, one short and one long operation with their codes
        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_DMA
        OWN     MBP_OWN_CLAIM, 2, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 0, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 1, 0, MBP_OWNER_ALU
        CONTEXT 0, 0x1000004, 0x1000007, 0x1234567, 0x0ABCDEF, 0x1, 0x1, 0x0100401, 0x1040010, OVSF_WORD(3, 4, 9), CG_GOLD + CG_OVSF
        CONTEXT 1, 0x20040, 0x20250, 0x1, 0x3FFFF, 0x1, 0x1, 0x8050, 0xFF60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B + CG_ZERO

        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VALU    OP_DESCR, LM_ONE + CS_CTX
        WAIT_RETIRED 1

        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 4)
        li      a0, 4096
        VALU    OP_DESCR, LM_ONE + CS_CTX
        CGSET   0, 0x24, 0x132B7C2
        CGSET   0, 0x2C, 10000

# The host resets the core once it sees the signal
        li      t0, MBP_MBX_C2H_MSG(2)
        li      t1, RESET_SIGNAL
        sw      t1, 0(t0)
1:      j       1b

# Second run: every context register is back at zero, so the chips are +1
second_run:
        li      s1, 0
        li      s9, MBP_CGEN_CTX(0)
1:      lw      t1, 0x00(s9)
        or      s1, s1, t1
        lw      t1, 0x08(s9)
        or      s1, s1, t1
        lw      t1, 0x0C(s9)
        or      s1, s1, t1
        lw      t1, 0x20(s9)
        or      s1, s1, t1
        lw      t1, 0x24(s9)
        or      s1, s1, t1
        lw      t1, 0x30(s9)
        or      s1, s1, t1
        addi    s9, s9, 64
        li      t0, MBP_CGEN_CTX(2)
        bne     s9, t0, 1b
        EXPECT  s1, 0, 4

        OWN     MBP_OWN_CLAIM, 0, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_ALU
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 128
        li      a1, 0
        VALU    OP_DESCR, LM_ONE + CS_CTX
        CONTEXT 0, 0x20040, 0x20250, 0x1, 0x3FFFF, 0x1, 0x1, 0x8050, 0xFF60, 0, CG_GOLD + CG_FIB_A + CG_FIB_B
        VCFG    CFG_S0, DESC0(128, 3, LINEAR, 1)
        VALU    OP_DESCR, LM_ONE + CS_CTX
        WAIT_RETIRED 2

        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3
        li      a0, 1
        j       mbp_exit
