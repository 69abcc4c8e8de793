# ============================================================================
# top_mac_ops.S  Every MAC operation, modifier and stream mode
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    OPS,            35

        .text
        .globl  main
main:
        mv      s0, ra

# Samples into banks 0 to 3, fill pattern into banks 4 to 7
        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

# CMUL at rate 4
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 4, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VMAC    MOP_CMUL, 0

# CMUL with CONJ, length 2, strides 3 and 2
        VMCFG   CFG_A0, DESC0(10, 3, LINEAR, 3)
        VMCFG   CFG_B0, DESC0(20, 1, LINEAR, 2)
        VMCFG   CFG_S0, DESC0(64, 4, LINEAR, 1)
        li      a0, 2
        VMAC    MOP_CMUL, MAC_CONJ

# CMUL of extreme samples, with and without CONJ
        VMCFG   CFG_A0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(80, 4, LINEAR, 1)
        li      a0, 200
        VMAC    MOP_CMUL, MAC_CONJ
        VMCFG   CFG_S0, DESC0(280, 4, LINEAR, 1)
        VMAC    MOP_CMUL, 0

# CMAC with product shifts 0 to 4, CLR, four dumps each
        VMCFG   CFG_POST, POST(16, 18)
        VMCFG   CFG_A0, DESC0(0, 3, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(64, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ
        VMCFG   CFG_A0, DESC0(100, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(200, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(4, 6, LINEAR, 1)
        li      a1, 1
        VMAC    MOP_CMAC, MAC_CLR
        VMCFG   CFG_A0, DESC0(300, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(8, 6, LINEAR, 1)
        li      a1, 2
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ
        VMCFG   CFG_A0, DESC0(400, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(12, 6, LINEAR, 1)
        li      a1, 3
        VMAC    MOP_CMAC, MAC_CLR
        VMCFG   CFG_A0, DESC0(500, 3, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(500, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(16, 6, LINEAR, 1)
        li      a1, 4
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ

# MAG2 with shift 3, eight dumps
        VMCFG   CFG_POST, POST(8, 20)
        VMCFG   CFG_A0, DESC0(700, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(32, 6, LINEAR, 1)
        li      a1, 3
        VMAC    MOP_MAG2, MAC_CLR

# Accumulation across two operations without dumps, then one dump
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_A0, DESC0(2048, 2, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(800, 0, LINEAR, 1)
        li      a0, 100
        li      a1, 1
        VMAC    MOP_CMAC, MAC_CLR
        VMCFG   CFG_A0, DESC0(900, 1, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(900, 3, LINEAR, 1)
        li      a0, 37
        li      a1, 2
        VMAC    MOP_CMAC, MAC_CONJ
        VMCFG   CFG_POST, POST(40, 12)
        VMCFG   CFG_A0, DESC0(1000, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(1000, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(48, 6, LINEAR, 1)
        li      a0, 40
        li      a1, 0
        VMAC    MOP_CMAC, 0

# MAG2 leaves acc.Q alone, so its dump carries the CMAC's Q part
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_A0, DESC0(1600, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(1600, 1, LINEAR, 1)
        li      a0, 24
        li      a1, 2
        VMAC    MOP_CMAC, MAC_CLR
        VMCFG   CFG_POST, POST(12, 18)
        VMCFG   CFG_A0, DESC0(1700, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(56, 6, LINEAR, 1)
        li      a0, 12
        li      a1, 7
        VMAC    MOP_SEARCH, 0
        li      a1, 1
        VMAC    MOP_MAG2, MAC_CONJ

# CMAC at rate 1 from strides 2 and 4, period 3, stride-4 dumps
        VMCFG   CFG_POST, POST(3, 16)
        VMCFG   CFG_A0, DESC0(1100, 0, LINEAR, 2)
        VMCFG   CFG_B0, DESC0(1100, 1, LINEAR, 4)
        VMCFG   CFG_S0, DESC0(64, 6, LINEAR, 4)
        li      a0, 30
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR

# CMAC at rate 2 with period 2 into a stride-2 stream, one dump a cycle
        VMCFG   CFG_POST, POST(2, 15)
        VMCFG   CFG_A0, DESC0(1200, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(1200, 1, LINEAR, -1)
        VMCFG   CFG_S0, DESC0(200, 6, LINEAR, 2)
        li      a0, 50
        li      a1, 1
        VMAC    MOP_CMAC, MAC_CLR

# CMAC at rate 4 with period 4
        VMCFG   CFG_POST, POST(4, 16)
        VMCFG   CFG_A0, DESC0(1300, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(1300, 1, LINEAR, 5)
        VMCFG   CFG_S0, DESC0(300, 6, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ

# CMAC at rate 4 into a stride-4 dump stream: the dumps alone pace the rate
        VMCFG   CFG_POST, POST(16, 17)
        VMCFG   CFG_A0, DESC0(1400, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(1400, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(500, 6, LINEAR, 4)
        li      a0, 64
        li      a1, 1
        VMAC    MOP_CMAC, MAC_CLR

# CMAC at rate 2 with period 2 into a stride-4 stream, one dump a cycle
        VMCFG   CFG_POST, POST(2, 16)
        VMCFG   CFG_A0, DESC0(1500, 0, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(600, 6, LINEAR, 4)
        li      a0, 40
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ

# MAG2 over 4096 samples with shift 4 and one dump
        VMCFG   CFG_POST, POST(4096, 24)
        VMCFG   CFG_A0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(400, 6, LINEAR, 1)
        li      a0, 4096
        li      a1, 4
        VMAC    MOP_MAG2, MAC_CLR

# COPY from a bit-reversed stream into a stride-2 stream
        VMCFG   CFG_A0, DESC0(64, 0, BITREV, 0)
        VMCFG   CFG_A1, DESC1_BITREV(5)
        VMCFG   CFG_S0, DESC0(0, 7, LINEAR, 2)
        li      a0, 64
        VMAC    MOP_COPY, 0

# COPY across a circular buffer, wrapping after 24 elements
        VMCFG   CFG_A0, DESC0(1040, 0, CIRC, 1)
        VMCFG   CFG_A1, DESC1_CIRC(1000, 64)
        VMCFG   CFG_S0, DESC0(200, 7, LINEAR, 1)
        li      a0, 100
        VMAC    MOP_COPY, 0

# COPY with a negative stride into a circular stream
        VMCFG   CFG_A0, DESC0(2000, 1, LINEAR, -3)
        VMCFG   CFG_S0, DESC0(310, 7, CIRC, 3)
        VMCFG   CFG_S1, DESC1_CIRC(300, 20)
        li      a0, 33
        VMAC    MOP_COPY, MAC_CONJ

# Butterflies of stages 3, 9 and 0, the second with CONJ and a stride-3 B
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(512, 7, LINEAR, 1)
        li      a0, 8
        li      a1, BFLY_OPERAND(3, 4)
        VMAC    MOP_BFLY, 0
        VMCFG   CFG_A0, DESC0(16, 3, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(40, 2, LINEAR, 3)
        VMCFG   CFG_S0, DESC0(540, 7, LINEAR, 1)
        li      a0, 7
        li      a1, BFLY_OPERAND(9, 100)
        VMAC    MOP_BFLY, MAC_CONJ
        VMCFG   CFG_A0, DESC0(3000, 0, LINEAR, -1)
        VMCFG   CFG_B0, DESC0(3000, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(560, 7, LINEAR, 1)
        li      a0, 2
        li      a1, BFLY_OPERAND(0, 0)
        VMAC    MOP_BFLY, 0
        VMCFG   CFG_A0, DESC0(200, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(400, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(600, 7, LINEAR, 1)
        li      a0, 256
        li      a1, BFLY_OPERAND(5, 256)
        VMAC    MOP_BFLY, 0

# Stage 1 with CONJ on extremes: twiddles W(0) and the exact conjugate of W(256)
        VMCFG   CFG_A0, DESC0(100, 3, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(200, 2, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(1200, 7, LINEAR, 1)
        li      a0, 40
        li      a1, BFLY_OPERAND(1, 0)
        VMAC    MOP_BFLY, MAC_CONJ
        VMCFG   CFG_S0, DESC0(1300, 7, LINEAR, 1)
        li      a0, 40
        li      a1, BFLY_OPERAND(1, 1)
        VMAC    MOP_BFLY, 0

# CMUL of full length into bank 5
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(0, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 5, LINEAR, 1)
        li      a0, 4096
        li      a1, 0
        VMAC    MOP_CMUL, 0

# SEARCH of 4096 samples, of 2 tied extremes and of a strided stream
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, 4096
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(0, 3, LINEAR, 0)
        li      a0, 2
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(3000, 2, LINEAR, 7)
        li      a0, 150
        VMAC    MOP_SEARCH, 0

# Results out
        WAIT_MAC_RETIRED OPS
        li      t0, MBP_VMAC_RES_STATUS
        lw      s2, 0(t0)
        EXPECT  s2, 4, 5
        li      t0, MBP_VMAC_RES_MAX
        li      t1, MBP_VMAC_RES_INDEX
        lw      s3, 0(t0)
        lw      s4, 0(t1)
        lw      s5, 0(t0)
        lw      s6, 0(t1)
        lw      s7, 0(t0)
        lw      s8, 0(t1)
        lw      s9, 0(t0)
        lw      s10, 0(t1)
        lw      s9, 0(t0)
        lw      s10, 0(t1)
        li      t0, MBP_VMAC_RES_STATUS
        lw      s2, 0(t0)
        EXPECT  s2, 0, 6
        li      t0, MBP_VSEQ_ACC_OVF(MBP_VMAC_BASE)
        lw      s2, 0(t0)
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      s2, 0(t0)
        EXPECT  s2, 0, 7

        OWN_BANKS MBP_OWN_TRANSFER, 4, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 3

        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS, 4
        li      t0, MBP_XBAR_RD_COUNT(0)
        lw      t1, 0(t0)
        lw      t2, 8(t0)
        lw      t3, 16(t0)
        lw      t4, 24(t0)
        lw      t5, 52(t0)
        lw      t6, 60(t0)
        li      a0, 1
        mv      ra, s0
        ret
