# ============================================================================
# top_mac_nobfly.S  BFLY traps in the build without the butterfly
# ============================================================================

#include "top_macros.inc"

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
        OWN_BANKS MBP_OWN_CLAIM, 0, 1, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 3
        OWN_BANKS MBP_OWN_TRANSFER, 0, 1, MBP_OWNER_DMA, MBP_OWNER_MAC

# BFLY is an illegal instruction; the stream setup before it is kept
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 1, LINEAR, 2)
        li      a0, 32
        li      a1, BFLY_OPERAND(1, 0)
        la      s3, bfly_done
bfly_op:
        VMAC    MOP_BFLY, 0
        li      a0, 4
        j       mbp_exit
bfly_done:
        EXPECT  s4, CAUSE_ILLEGAL, 5
        la      t6, bfly_op
        EXPECT_REG s7, t6, 6
        EXPECT  s5, (MOP_BFLY << 25) | (11 << 20) | (10 << 15) | 0x2b, 7

# The other operations still run
        VMAC    MOP_COPY, MAC_CONJ
        WAIT_MAC_RETIRED 1
        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 8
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
