# ============================================================================
# top_mac_sat.S  Accumulator saturation over 4096 elements at -6 dBFS
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            10

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 3, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_DMA, MBP_OWNER_MAC
        li      s1, MBP_VSEQ_ACC_OVF(MBP_VMAC_BASE)

# Shift 0: every lane ends one above its largest value and saturates
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        li      a0, 4096
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ
        WAIT_MAC_RETIRED 1
        lw      t1, 0(s1)
        EXPECT  t1, 0xF, 2
        li      t1, 0x5
        sw      t1, 0(s1)
        lw      t1, 0(s1)
        EXPECT  t1, 0xA, 3
        li      t1, 0xF
        sw      t1, 0(s1)

# Taking the same amount off leaves -1 a lane instead of 0
        VMCFG   CFG_POST, POST(4096, 0)
        VMCFG   CFG_B0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)
        VMAC    MOP_CMAC, MAC_CONJ

# Shift 2: exact, and back to zero
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        li      a1, 2
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ
        VMCFG   CFG_POST, POST(4096, 0)
        VMCFG   CFG_B0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1, 3, LINEAR, 1)
        VMAC    MOP_CMAC, MAC_CONJ
        WAIT_MAC_RETIRED 4
        lw      t1, 0(s1)
        EXPECT  t1, 0, 4

# Direct dumps of the full sums with shifts 2 and 0
        VMCFG   CFG_POST, POST(4096, 26)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(2, 3, LINEAR, 1)
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ
        VMCFG   CFG_POST, POST(4096, 28)
        VMCFG   CFG_S0, DESC0(3, 3, LINEAR, 1)
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ

# Without CONJ the products are imaginary: Q saturates, I stays 0
        VMCFG   CFG_POST, POST(4096, 0)
        VMCFG   CFG_S0, DESC0(4, 3, LINEAR, 1)
        VMAC    MOP_CMAC, MAC_CLR

# MAG2 with shifts 0 (saturating) and 2 (exact)
        VMCFG   CFG_POST, POST(4096, 28)
        VMCFG   CFG_S0, DESC0(8, 3, LINEAR, 1)
        VMAC    MOP_MAG2, MAC_CLR
        WAIT_MAC_RETIRED 8
        lw      s2, 0(s1)
        li      t1, 0xF
        sw      t1, 0(s1)
        li      a1, 2
        VMCFG   CFG_POST, POST(4096, 26)
        VMCFG   CFG_S0, DESC0(12, 3, LINEAR, 1)
        VMAC    MOP_MAG2, MAC_CLR

# Rate 1 puts every element in lane 0, so only flag 0 rises
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 4)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 4)
        li      a0, 4096
        li      a1, 2
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ

# Results out
        WAIT_MAC_RETIRED OPS
        lw      s3, 0(s1)
        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        mv      ra, s0
        ret
