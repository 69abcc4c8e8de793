# ============================================================================
# top_mac_search.S  SEARCH back to back, result FIFO pops and overflow
# ============================================================================

#include "top_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    RESULTS,        0x00011000
        .equ    OPS,            11
        .equ    MEIE,           0x800
        .equ    MSTATUS_MIE,    0x8
        .equ    CAUSE_EXTERNAL, 0x8000000B

        .text
        .globl  main
main:
        mv      s0, ra
        OWN_BANKS MBP_OWN_CLAIM, 0, 2, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 2, MBP_OWNER_DMA, MBP_OWNER_MAC
        li      s1, MBP_VMAC_RES_STATUS
        li      s2, MBP_VMAC_RES_MAX
        li      s3, MBP_VMAC_RES_INDEX

# Ten searches back to back; the queue fills and the last two pushes drop
        li      a1, 0
        VMCFG   CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, 2
        VMAC    MOP_SEARCH, 0
        li      a0, 16
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(5, 0, LINEAR, 2)
        li      a0, 100
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(0, 1, LINEAR, 1)
        li      a0, 4096
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(0, 2, LINEAR, 1)
        li      a0, 64
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(256, 0, BITREV, 0)
        VMCFG   CFG_A1, DESC1_BITREV(6)
        li      a0, 128
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(520, 1, CIRC, -1)
        VMCFG   CFG_A1, DESC1_CIRC(500, 40)
        li      a0, 90
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(3000, 0, LINEAR, 3)
        li      a0, 300
        VMAC    MOP_SEARCH, 0
        li      a0, 7
        VMAC    MOP_SEARCH, 0
        VMCFG   CFG_A0, DESC0(100, 1, LINEAR, -4)
        li      a0, 25
        VMAC    MOP_SEARCH, 0

# Queue level and BUSY while the searches run
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        lw      t2, 0(t0)

# The level as each push lands, read in consecutive polls
        li      s4, 0
        li      t2, 8
1:      lw      t1, 0(s1)
        add     s4, s4, t1
        andi    t1, t1, 0xF
        bltu    t1, t2, 1b
        WAIT_MAC_RETIRED 10
        lw      t1, 0(s1)
        EXPECT  t1, 0x108, 3
        li      t0, MBP_EVT_IRQ_STATUS
        lw      t1, 0(t0)
        srli    t1, t1, 11
        andi    t1, t1, 1
        EXPECT  t1, 1, 4

# Pop every entry; the maxima and indices go through the trace and the DTCM
        li      t3, RESULTS
        li      t4, 8
2:      lw      t1, 0(s2)
        lw      t2, 0(s3)
        sw      t1, 0(t3)
        sw      t2, 4(t3)
        addi    t3, t3, 8
        addi    t4, t4, -1
        bnez    t4, 2b
        lw      t1, 0(s1)
        EXPECT  t1, 0x100, 5
        lw      t1, 0(s2)
        EXPECT  t1, 0, 6
        lw      t1, 0(s3)
        EXPECT  t1, 0, 7

# The overflow bit clears by writing one; level bits ignore the write
        li      t1, 0x1FF
        sw      t1, 0(s1)
        lw      t1, 0(s1)
        EXPECT  t1, 0, 8

# One more search, popped in the cycle after its push can be seen
        VMCFG   CFG_A0, DESC0(4000, 1, LINEAR, 1)
        li      a0, 96
        VMAC    MOP_SEARCH, 0
3:      lw      t1, 0(s1)
        beqz    t1, 3b
        lw      t1, 0(s2)
        lw      t2, 0(s3)
        lw      t1, 0(s1)
        EXPECT  t1, 0, 9

        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS, 10

# MAC_FIFO as the controller's external interrupt: the ninth of nine searches
# drops and the handler is entered a fixed number of cycles later
        la      t0, handler
        csrw    mtvec, t0
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_MAC_FIFO
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_EN_CTL
        sw      t1, 0(t0)
        li      t0, MEIE
        csrs    mie, t0
        csrsi   mstatus, MSTATUS_MIE
        li      a0, 2
        la      s3, fifo_irq_done
        .rept   9
        VMAC    MOP_SEARCH, 0
        .endr
        li      s5, 0
1:      addi    s5, s5, 1
        j       1b
fifo_irq_done:
        EXPECT  s4, CAUSE_EXTERNAL, 11
        EXPECT  s6, 0x108, 12
        li      t0, MBP_EVT_IRQ_STATUS
        lw      t1, 0(t0)
        srli    t1, t1, 11
        andi    t1, t1, 1
        EXPECT  t1, 0, 13
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, OPS + 9, 14
        li      a0, 1
        mv      ra, s0
        ret

# Record the cause, the loop count and the FIFO status, clear the source and
# its enable, and resume at s3
handler:
        csrr    s4, mcause
        csrr    s7, mepc
        li      t0, MBP_VMAC_RES_STATUS
        lw      s6, 0(t0)
        li      t1, 0x100
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_STATUS
        li      t1, MBP_IRQ_MAC_FIFO
        sw      t1, 0(t0)
        li      t0, MBP_EVT_IRQ_EN_CTL
        sw      zero, 0(t0)
        csrw    mepc, s3
        mret
