# ============================================================================
# top_demap_order.S  Operations queued right behind a DEMAP
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    MOP_DEMAP,      MBP_MAC_DEMAP
        .equ    CFG_DSCALE,     MBP_VCFG_DEMAP_SCALE
        .equ    CFG_DWEIGHT,    MBP_VCFG_DEMAP_WEIGHT
        .equ    BPSK,           MBP_DEMAP_BPSK
        .equ    QPSK,           MBP_DEMAP_QPSK
        .equ    QAM16,          MBP_DEMAP_QAM16
        .equ    QAM64,          MBP_DEMAP_QAM64
        .equ    WCONST,         MBP_DEMAP_WCONST

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    HANDOVER_LISTS, 0x00002000
        .equ    LLR_BANK,       2

        .set    case, 0
        .set    handover, 0

# Poll VSEQ_RETIRED of the MAC cluster until it reaches s11
        .macro  WAIT_COUNT
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
.Lwait_count\@:
        lw      t1, 0(t0)
        bltu    t1, s11, .Lwait_count\@
        .endm

# Poll DMA_STATUS until the list ends; fail with code unless DONE
        .macro  DMA_WAIT code
        li      t0, MBP_DMA_STATUS
.Ldma_wait\@:
        lw      t1, 0(t0)
        andi    t2, t1, MBP_DMA_STATUS_BUSY
        bnez    t2, .Ldma_wait\@
        li      t2, MBP_DMA_STATUS_DONE
        beq     t1, t2, .Ldma_wait_done\@
        li      a0, \code
        j       mbp_exit
.Ldma_wait_done\@:
        .endm

# Streams of the DEMAP of case: symbols from bank 0, weights from bank 1,
# LLR words into LLR_BANK at 64 x case
        .macro  DEMAP_STREAMS scale
        VMCFG   CFG_A0, DESC0(16 * case, 0, LINEAR, 1)
        VMCFG   CFG_B0, DESC0(16 * case, 1, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(64 * case, LLR_BANK, LINEAR, 1)
        VMCFG   CFG_DSCALE, \scale
        .endm

# ============================================================================
# Cases
# ============================================================================

# A DEMAP of demap_length symbols, then op of length on banks 3 and 4 at
# once, with its dumps or elements into bank 5 at 64 x case. Only
# configuration writes lie between the two, so op waits in the queue for
# rule 1 and then for rule 5 when it would retire first.
        .macro  DEMAP_THEN operand, demap_length, scale, op, mods, length, post
        DEMAP_STREAMS \scale
        li      s1, DESC0(16 * case, 3, LINEAR, 1)
        li      s2, DESC0(16 * case, 4, LINEAR, 1)
        li      s3, DESC0(64 * case, 5, LINEAR, 1)
        li      s4, \post
        li      a0, \demap_length
        li      a1, \operand
        li      a2, \length
        li      a3, 0
        VMAC    MOP_DEMAP, 0
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_B0, s2
        VMCFGR  CFG_S0, s3
        VMCFGR  CFG_POST, s4
        VMACR   \op, \mods
        addi    s11, s11, 2
        WAIT_COUNT
        .if \op == MOP_SEARCH
        li      t0, MBP_VMAC_RES_MAX
        lw      t1, 0(t0)
        li      t0, MBP_VMAC_RES_INDEX
        lw      t1, 0(t0)
        .endif
        .set    case, case + 1
        .endm

# A BFLY4 of 8 butterflies from banks 3 and 4 into bank 5, then a DEMAP at
# once. The DEMAP is not a BFLY4, so rule 1 counts the BFLY4's last element
# group one cycle late.
        .macro  BFLY4_THEN operand, demap_length, scale
        VMCFG   CFG_A0, DESC0_PAIRED(16 * case, 3)
        VMCFG   CFG_A1, DESC1_PAIRED(2)
        VMCFG   CFG_B0, DESC0_PAIRED(16 * case, 4)
        VMCFG   CFG_B1, DESC1_PAIRED(2)
        VMCFG   CFG_S0, DESC0(64 * case, 5, LINEAR, 1)
        VMCFG   CFG_DSCALE, \scale
        li      s1, DESC0(16 * case, 0, LINEAR, 1)
        li      s2, DESC0(16 * case, 1, LINEAR, 1)
        li      s3, DESC0(64 * case, LLR_BANK, LINEAR, 1)
        li      a0, 8
        li      a1, BFLY_OPERAND(2, 0)
        li      a2, \demap_length
        li      a3, \operand
        VMAC    MOP_BFLY4, 0
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_B0, s2
        VMCFGR  CFG_S0, s3
        VMACR   MOP_DEMAP, 0
        addi    s11, s11, 2
        WAIT_COUNT
        .set    case, case + 1
        .endm

# A DEMAP, then a BFLY4 of 8 butterflies at once
        .macro  DEMAP_THEN_BFLY4 operand, demap_length, scale
        DEMAP_STREAMS \scale
        VMCFG   CFG_A1, DESC1_PAIRED(2)
        VMCFG   CFG_B1, DESC1_PAIRED(2)
        li      s1, DESC0_PAIRED(16 * case, 3)
        li      s2, DESC0_PAIRED(16 * case, 4)
        li      s3, DESC0(64 * case, 5, LINEAR, 1)
        li      a0, \demap_length
        li      a1, \operand
        li      a2, 8
        li      a3, BFLY_OPERAND(4, 8)
        VMAC    MOP_DEMAP, 0
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_B0, s2
        VMCFGR  CFG_S0, s3
        VMACR   MOP_BFLY4, MAC_CONJ
        addi    s11, s11, 2
        WAIT_COUNT
        .set    case, case + 1
        .endm

# Two DEMAPs back to back, the second one's symbols from bank 3 into bank 5
        .macro  DEMAP_TWICE first, second, demap_length, scale
        DEMAP_STREAMS \scale
        li      s1, DESC0(16 * case, 3, LINEAR, 1)
        li      s2, DESC0(16 * case, 4, LINEAR, 1)
        li      s3, DESC0(64 * case, 5, LINEAR, 1)
        li      a0, \demap_length
        li      a1, \first
        li      a2, \demap_length
        li      a3, \second
        VMAC    MOP_DEMAP, 0
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_B0, s2
        VMCFGR  CFG_S0, s3
        VMACR   MOP_DEMAP, 0
        addi    s11, s11, 2
        WAIT_COUNT
        .set    case, case + 1
        .endm

# A DEMAP and a young operation without stores on banks 3 and 4. The poll
# waits for the count that includes the young operation, then LLR_BANK goes
# to the DMA, whose list saves the DEMAP's words at once. Rule 5 makes the
# young operation retire with the DEMAP, so every word is in the bank when
# the count moves. nops places a poll load in the first cycle that sees
# the count, which makes the TRANSFER the earliest a poll allows.
        .macro  DEMAP_HANDOVER operand, demap_length, scale, young, length, nops
        DEMAP_STREAMS \scale
        VMCFG   CFG_POST, 0
        li      t0, MBP_DMA_HEAD
        li      t1, HANDOVER_LISTS + 16 * handover
        sw      t1, 0(t0)
        li      s1, DESC0(16 * case, 3, LINEAR, 1)
        li      s2, DESC0(16 * case, 4, LINEAR, 1)
        li      s5, MBP_XBAR_OWN_CMD
        li      s6, MBP_OWN_CMD(MBP_OWN_TRANSFER, LLR_BANK, MBP_OWNER_MAC, MBP_OWNER_DMA)
        li      s7, MBP_DMA_CTRL
        li      s8, MBP_DMA_CTRL_START
        li      s9, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        addi    s11, s11, 2
        li      a0, \demap_length
        li      a1, \operand
        li      a2, \length
        li      a3, 0
        VMAC    MOP_DEMAP, 0
        VMCFGR  CFG_A0, s1
        VMCFGR  CFG_B0, s2
        VMACR   \young, MAC_CLR
        .rept   \nops
        nop
        .endr
.Lhandover_poll\@:
        lw      t1, 0(s9)
        bltu    t1, s11, .Lhandover_poll\@
        sw      s6, 0(s5)
        sw      s8, 0(s7)
        DMA_WAIT 0x100 + case

        # The MAC cluster must not have faulted
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 0x200 + case
        OWN     MBP_OWN_TRANSFER, LLR_BANK, MBP_OWNER_DMA, MBP_OWNER_MAC
        .if \young == MOP_SEARCH
        li      t0, MBP_VMAC_RES_INDEX
        lw      t1, 0(t0)
        .endif
        .set    case, case + 1
        .set    handover, handover + 1
        .endm

# ============================================================================
# Program
# ============================================================================

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 5, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 5, MBP_OWNER_DMA, MBP_OWNER_MAC
        VMCFG   CFG_DWEIGHT, 256
        li      s11, 0

# Operations without stores retire 4 to 1 cycles ahead of the DEMAP when
# they start at rule 1, so rule 5 holds them. A SEARCH of 4 steps retires
# with the DEMAP, a CMUL and a CMAC with a dump after it, so these start at
# rules 1 and 4. The last two DEMAPs have a single step, of 3 words and of
# one padded word.
        DEMAP_THEN QPSK | WCONST,   32, MBP_DEMAP_SCALE(2000, 16), MOP_CMAC, MAC_CLR, 4, POST(0, 0)
        DEMAP_THEN QAM16,           32, MBP_DEMAP_SCALE(2000, 20), MOP_CMAC, MAC_CLR, 8, POST(0, 0)
        DEMAP_THEN QAM64 | WCONST,  24, MBP_DEMAP_SCALE(1500, 16), MOP_MAG2, MAC_CLR, 4, POST(0, 0)
        DEMAP_THEN BPSK | WCONST,   64, MBP_DEMAP_SCALE(3000, 15), MOP_MAG2, MAC_CLR, 12, POST(0, 0)
        DEMAP_THEN QAM16 | WCONST,  16, MBP_DEMAP_SCALE(2500, 16), MOP_SEARCH, 0, 4, POST(0, 0)
        DEMAP_THEN QPSK,            32, MBP_DEMAP_SCALE(2000, 20), MOP_SEARCH, 0, 16, POST(0, 0)
        DEMAP_THEN QAM64,           30, MBP_DEMAP_SCALE(1200, 21), MOP_CMUL, MAC_CONJ, 16, POST(0, 0)
        DEMAP_THEN QAM16 | WCONST,  32, MBP_DEMAP_SCALE(2000, 16), MOP_CMAC, MAC_CLR, 4, POST(4, 12)
        DEMAP_THEN QAM64 | WCONST,   2, MBP_DEMAP_SCALE(1800, 16), MOP_CMAC, MAC_CLR, 4, POST(0, 0)
        DEMAP_THEN BPSK,             3, MBP_DEMAP_SCALE(2000, 20), MOP_SEARCH, 0, 2, POST(0, 0)

# BFLY4 and DEMAP in both orders, and two DEMAPs
        BFLY4_THEN QAM64 | WCONST,  20, MBP_DEMAP_SCALE(1500, 16)
        BFLY4_THEN QAM16,           28, MBP_DEMAP_SCALE(2000, 20)
        DEMAP_THEN_BFLY4 QPSK | WCONST, 32, MBP_DEMAP_SCALE(2000, 16)
        DEMAP_THEN_BFLY4 QAM64,     18, MBP_DEMAP_SCALE(1500, 21)
        DEMAP_TWICE QAM16 | WCONST, QAM64 | WCONST, 20, MBP_DEMAP_SCALE(1500, 16)

# Hand-overs of the LLR bank behind a young operation
        DEMAP_HANDOVER QAM16 | WCONST, 32, MBP_DEMAP_SCALE(2000, 16), MOP_CMAC, 4, 5
        DEMAP_HANDOVER QAM64,          24, MBP_DEMAP_SCALE(1500, 21), MOP_CMAC, 4, 3
        DEMAP_HANDOVER QPSK | WCONST,  40, MBP_DEMAP_SCALE(2000, 16), MOP_MAG2, 4, 1
        DEMAP_HANDOVER QAM64 | WCONST, 20, MBP_DEMAP_SCALE(1500, 16), MOP_SEARCH, 4, 1
        DEMAP_HANDOVER BPSK,           64, MBP_DEMAP_SCALE(2000, 20), MOP_MAG2, 8, 1
        DEMAP_HANDOVER QAM16,          16, MBP_DEMAP_SCALE(2000, 20), MOP_SEARCH, 8, 1

# Every case's words out, and no fault left
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 3
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT_REG t1, s11, 4
        OWN     MBP_OWN_TRANSFER, LLR_BANK, MBP_OWNER_MAC, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 5
        li      a0, 1
        mv      ra, s0
        ret
