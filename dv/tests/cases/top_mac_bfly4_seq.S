# ============================================================================
# top_mac_bfly4_seq.S  Operations right behind a BFLY4, retire-counter hand-over
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    HANDOVER_LIST,  0x00001200
        .equ    SECOND_LIST,    0x00001300

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 7, MBP_OWNER_DMA, MBP_OWNER_MAC
        li      s11, 0

# BFLY4 of 2^log2_length butterflies from banks 0 and 1 at offset in, pair
# distance twice the length, into bank 2 at offset out. The registers of
# the operation behind it are loaded first, so that its pushes follow at
# once.
        .macro  BFLY4_AHEAD log2_length, in, out
        li      s1, DESC0_PAIRED(\in, 0)
        li      s2, DESC1_PAIRED(\log2_length + 1)
        li      s3, DESC0_PAIRED(\in, 1)
        li      s4, DESC0(\out, 2, LINEAR, 1)
        li      a0, 1 << \log2_length
        li      a1, BFLY_OPERAND(2, 0)
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_A1, s2
        VMCFGR  CFG_B0, s3
        VMCFGR  CFG_B1, s2
        VMCFGR  CFG_S0, s4
        .endm

# Wait for every operation so far, count in s11
        .macro  SETTLE ops
        addi    s11, s11, \ops
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
.Lsettle\@:
        lw      t1, 0(t0)
        bltu    t1, s11, .Lsettle\@
        .endm

# Read the oldest result FIFO entry into s9 and s10
        .macro  POP_RESULT
        li      t0, MBP_VMAC_RES_MAX
        lw      s9, 0(t0)
        li      t0, MBP_VMAC_RES_INDEX
        lw      s10, 0(t0)
        .endm

# One BFLY4 and each follower for two BFLY4 lengths: 2 butterflies, the last
# stage of a 16-point transform, where the follower waits on the skewed
# second butterfly, and 8, where the follower is queued well ahead
        .irp    log2_length, 1, 3
        .set    length, 1 << \log2_length
        .set    in, 16 * (\log2_length / 3)
        .set    out, 64 * (\log2_length / 3)

# SEARCH of 2 and of 12 elements on bank 3
        .irp    search_length, 2, 12
        li      s5, DESC0(0, 3, LINEAR, 1)
        li      a2, \search_length
        li      a3, 0
        BFLY4_AHEAD \log2_length, in, out
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMACR   MOP_SEARCH, 0
        SETTLE  2
        POP_RESULT
        .set    out, out + 4 * length
        .endr

# CMAC of banks 3 and 5 with one dump into bank 6, its period written ahead
        li      s5, DESC0(0, 3, LINEAR, 1)
        li      s6, DESC0(0, 5, LINEAR, 1)
        li      s7, DESC0(8 * length, 6, LINEAR, 1)
        li      s8, POST(4, 0)
        li      a2, 4
        li      a3, 0
        VMCFGR  CFG_POST, s8
        BFLY4_AHEAD \log2_length, in, out
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_B0, s6
        VMCFGR  CFG_S0, s7
        VMACR   MOP_CMAC, MAC_CLR
        SETTLE  2
        .set    out, out + 4 * length

# MAG2 of bank 3, product shift 1, with one dump into bank 6
        li      s7, DESC0(8 * length + 1, 6, LINEAR, 1)
        li      a3, 1
        BFLY4_AHEAD \log2_length, in, out
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_S0, s7
        VMACR   MOP_MAG2, MAC_CLR
        SETTLE  2
        .set    out, out + 4 * length
        li      s8, 0
        VMCFGR  CFG_POST, s8

# COPY of bank 3 into bank 6
        li      s7, DESC0(8 * length + 2, 6, LINEAR, 1)
        li      a2, 6
        BFLY4_AHEAD \log2_length, in, out
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_S0, s7
        VMACR   MOP_COPY, 0
        SETTLE  2
        .set    out, out + 4 * length

# BFLY of banks 3 and 5 into bank 6
        li      s7, DESC0(8 * length + 8, 6, LINEAR, 1)
        li      a3, BFLY_OPERAND(5, 3)
        BFLY4_AHEAD \log2_length, in, out
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_B0, s6
        VMCFGR  CFG_S0, s7
        VMACR   MOP_BFLY, 0
        SETTLE  2
        .set    out, out + 4 * length

# CMUL of banks 3 and 5 into bank 6
        li      s7, DESC0(8 * length + 20, 6, LINEAR, 1)
        li      a3, 0
        BFLY4_AHEAD \log2_length, in, out
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMCFGR  CFG_B0, s6
        VMCFGR  CFG_S0, s7
        VMACR   MOP_CMUL, 0
        SETTLE  2
        .set    out, out + 4 * length
        .endr

# Bank 7 handed to the DMA as soon as the retire counter shows the BFLY4
# that writes it: once right behind a short SEARCH that could retire first,
# once with the BFLY4 alone
        li      s1, DESC0_PAIRED(64, 0)
        li      s2, DESC1_PAIRED(4)
        li      s3, DESC0_PAIRED(64, 1)
        li      s4, DESC0(0, 7, LINEAR, 1)
        li      s5, DESC0(0, 3, LINEAR, 1)
        li      a0, 8
        li      a1, BFLY_OPERAND(0, 0)
        li      a2, 2
        li      a3, 0
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_A1, s2
        VMCFGR  CFG_B0, s3
        VMCFGR  CFG_B1, s2
        VMCFGR  CFG_S0, s4
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s5
        VMACR   MOP_SEARCH, 0
        SETTLE  2
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN HANDOVER_LIST, 3
        POP_RESULT
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC

        li      s4, DESC0(32, 7, LINEAR, 1)
        li      a1, BFLY_OPERAND(1, 3)
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_S0, s4
        VMAC    MOP_BFLY4, MAC_CONJ
        SETTLE  1
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SECOND_LIST, 4

# Results out
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 5
        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 6
        li      a0, 1
        mv      ra, s0
        ret
