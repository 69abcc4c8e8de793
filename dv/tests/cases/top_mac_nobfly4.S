# ============================================================================
# top_mac_nobfly4.S  BFLY4 traps in the build without the butterfly
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    CAUSE_ILLEGAL,  2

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
        OWN_BANKS MBP_OWN_CLAIM, 0, 2, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 3
        OWN_BANKS MBP_OWN_TRANSFER, 0, 2, MBP_OWNER_DMA, MBP_OWNER_MAC

# BFLY4 with a correct setup is an illegal instruction, with and without CONJ
        VMCFG   CFG_A0, DESC0_PAIRED(0, 0)
        VMCFG   CFG_A1, DESC1_PAIRED(2)
        VMCFG   CFG_B0, DESC0_PAIRED(0, 1)
        VMCFG   CFG_B1, DESC1_PAIRED(2)
        VMCFG   CFG_S0, DESC0(0, 2, LINEAR, 1)
        li      a0, 2
        li      a1, BFLY_OPERAND(0, 0)
        la      s3, plain_done
plain_op:
        VMAC    MOP_BFLY4, 0
        li      a0, 4
        j       mbp_exit
plain_done:
        EXPECT  s4, CAUSE_ILLEGAL, 5
        la      t6, plain_op
        EXPECT_REG s7, t6, 6
        EXPECT  s5, (MOP_BFLY4 << 25) | (11 << 20) | (10 << 15) | 0x2b, 7
        la      s3, conj_done
conj_op:
        VMAC    MOP_BFLY4, MAC_CONJ
        li      a0, 8
        j       mbp_exit
conj_done:
        EXPECT  s4, CAUSE_ILLEGAL, 9
        la      t6, conj_op
        EXPECT_REG s7, t6, 10

# The cluster did not fault, and a COPY of bank 0 into bank 2 runs after it
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 11
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, 16
        VMAC    MOP_COPY, 0
        WAIT_MAC_RETIRED 1
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 12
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
