# ============================================================================
# top_mac_clear.S  Fault clear timing, dumps cut by a fault, FIFO push on pop
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    CLEAR_NOPS,     2
        .equ    POP_NOPS,       31
        .equ    LATE_NOPS,      22

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_DMA, MBP_OWNER_MAC
        li      s1, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        li      s2, MBP_VSEQ_CTRL(MBP_VMAC_BASE)
        li      s3, MBP_VSEQ_CTRL_CLEAR

# Refused first read. A CLEAR in the fault cycle F does nothing, and one in
# F+1 takes effect in F+4, four cycles after the last read step. The status
# is read in every cycle from F+1 on.
        VMCFG   CFG_A0, DESC0(0, 6, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 64
        li      a1, 0
refused_op:
        VMAC    MOP_CMUL, 0
        .rept   CLEAR_NOPS
        nop
        .endr
clear_in_fault:
        sw      s3, 0(s2)
        sw      s3, 0(s2)
        lw      t1, 0(s1)
        lw      t2, 0(s1)
        lw      t3, 0(s1)
        lw      t4, 0(s1)
        lw      t5, 0(s1)
        lw      t6, 0(s1)
        li      t0, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)
        lw      t1, 0(t0)

# A refused dump store: data that reached the port by F still updates and
# completed periods still clear, so the open period stays in the lanes
        VMCFG   CFG_POST, POST(8, 0)
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        li      a0, 64
        li      a1, 4
        VMAC    MOP_CMAC, MAC_CLR
        li      t0, 200
1:      addi    t0, t0, -1
        bnez    t0, 1b
        sw      s3, 0(s2)
        lw      t1, 0(s1)
        VMCFG   CFG_POST, POST(4, 16)
        VMCFG   CFG_A0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)
        li      a0, 4
        li      a1, 0
        VMAC    MOP_CMAC, 0
        WAIT_MAC_RETIRED 1

# Fill the result FIFO with eight searches
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, 2
        .rept   8
        VMAC    MOP_SEARCH, 0
        .endr
        WAIT_MAC_RETIRED 9
        li      s4, MBP_VMAC_RES_INDEX
        li      s5, MBP_VMAC_RES_STATUS

# A search that retires in the cycle of a pop is taken
        li      a0, 100
        VMAC    MOP_SEARCH, 0
        .rept   POP_NOPS
        nop
        .endr
pop_with_push:
        lw      t1, 0(s4)
        lw      t2, 0(s5)
        EXPECT  t2, 8, 3

# One that retires a cycle before the pop is dropped
        li      a0, 60
        VMAC    MOP_SEARCH, 0
        .rept   LATE_NOPS
        nop
        .endr
pop_after_push:
        lw      t1, 0(s4)
        lw      t2, 0(s5)
        EXPECT  t2, 0x107, 4

# Results out
        WAIT_MAC_RETIRED 11
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        mv      ra, s0
        ret
