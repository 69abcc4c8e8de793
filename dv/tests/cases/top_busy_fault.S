# ============================================================================
# top_busy_fault.S  Cluster status in every cycle around a fault
# ============================================================================

#include "top_fft4_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    CAUSE_ILLEGAL,  2
        .equ    READS,          24

# A bank lent to the DMA before the pushes refuses the first step that enters
# it. Banks: ALU 0 (A), 1 (S), 2 (CORR ahead); MAC 4 (A), 5 (B), 6 (S), 7
# (MAG2 ahead).

        .text
        .globl  main
main:
        mv      s0, ra
        la      t0, handler
        csrw    mtvec, t0
        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_DMA, MBP_OWNER_ALU
        OWN_BANKS MBP_OWN_TRANSFER, 4, 7, MBP_OWNER_DMA, MBP_OWNER_MAC
        j       cases

# ============================================================================
# Helpers
# ============================================================================

# Status loads in consecutive cycles, t0 holding the address
        .macro  STATUS_READS count
        .rept   \count
        lw      t1, 0(t0)
        .endr
        .endm

# Clear the fault and wait until it has acted
        .macro  CLEAR_WAIT base
        li      t0, MBP_VSEQ_CTRL(\base)
        li      t1, MBP_VSEQ_CTRL_CLEAR
        sw      t1, 0(t0)
        li      t0, MBP_VSEQ_STATUS(\base)
.Lclear_wait\@:
        lw      t1, 0(t0)
        andi    t1, t1, 1
        bnez    t1, .Lclear_wait\@
        lw      t1, 0(t0)
        .endm

        .macro  LEND bank, owner
        OWN     MBP_OWN_TRANSFER, \bank, \owner, MBP_OWNER_DMA
        .endm

        .macro  GIVE_BACK bank, owner
        OWN     MBP_OWN_TRANSFER, \bank, MBP_OWNER_DMA, \owner
        .endm

# Copies of the last operation, queued behind it
        .macro  ALU_QUEUE count, op, mods
        .rept   \count
        VALU    \op, \mods
        .endr
        .endm

        .macro  MAC_QUEUE count, op, mods
        .rept   \count
        VMAC    \op, \mods
        .endr
        .endm

# ============================================================================
# ALU cluster
# ============================================================================

# THR of 64 steps whose first store is refused, with queued THRs behind it
        .macro  ALU_STORE_CASE queued
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        VCFG    CFG_POST, 0
        LEND    1, MBP_OWNER_ALU
        li      a0, 256
        li      a1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        VALU    OP_THR, LM_ONE
        ALU_QUEUE \queued, OP_THR, LM_ONE
        STATUS_READS READS
        GIVE_BACK 1, MBP_OWNER_ALU
        CLEAR_WAIT MBP_VALU_BASE
        .endm

# A CORR of 16 steps on bank 2, then a THR whose first read is refused,
# with queued THRs behind it. The CORR retires in F+1.
        .macro  ALU_READ_CASE queued
        VCFG    CFG_A0, DESC0(0, 2, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        VCFG    CFG_POST, 0
        LEND    0, MBP_OWNER_ALU
        li      a0, 64
        li      a1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        VALU    OP_CORR, LM_ONE
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        li      a0, 256
        VALU    OP_THR, LM_ONE
        ALU_QUEUE \queued, OP_THR, LM_ONE
        STATUS_READS READS
        GIVE_BACK 0, MBP_OWNER_ALU
        CLEAR_WAIT MBP_VALU_BASE
        .endm

# A CORR of 16 steps, then a THR with A and S on bank 0, which faults at its
# start while the CORR is in flight, with queued operations behind it
        .macro  ALU_CONFIG_CASE queued
        VCFG    CFG_A0, DESC0(0, 2, LINEAR, 1)
        VCFG    CFG_POST, 0
        li      a0, 64
        li      a1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        VALU    OP_CORR, LM_ONE
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(512, 0, LINEAR, 1)
        li      a0, 256
        VALU    OP_THR, LM_ONE
        ALU_QUEUE \queued, OP_THR, LM_ONE
        STATUS_READS READS
        CLEAR_WAIT MBP_VALU_BASE
        .endm

cases:
        ALU_STORE_CASE 0
        ALU_STORE_CASE 1
        ALU_STORE_CASE 3
        ALU_READ_CASE 0
        ALU_READ_CASE 1
        ALU_READ_CASE 2
        ALU_CONFIG_CASE 0
        ALU_CONFIG_CASE 1
        ALU_CONFIG_CASE 2

# THR of 2 steps whose second store is refused, so it retires before F
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        li      a0, 8
        li      a1, 0
        li      a2, MBP_XBAR_OWN_CMD
        li      a3, MBP_OWN_CMD(MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_DMA)
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        VALU    OP_THR, LM_ONE
        STATUS_READS 6
        sw      a3, 0(a2)
        STATUS_READS READS
        GIVE_BACK 1, MBP_OWNER_ALU
        CLEAR_WAIT MBP_VALU_BASE

# A push in the fault cycle of a refused store is dropped and traps. The
# handler reads the status from F+5.
        VCFG    CFG_A0, DESC0(0, 0, LINEAR, 1)
        VCFG    CFG_S0, DESC0(0, 1, LINEAR, 1)
        LEND    1, MBP_OWNER_ALU
        li      a0, 256
        li      a1, 0
        la      s3, alu_dropped_done
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        VALU    OP_THR, LM_ONE
        STATUS_READS 9
        VALU    OP_THR, LM_ONE
        li      a0, 10
        j       mbp_exit
alu_dropped_done:
        EXPECT  s4, CAUSE_ILLEGAL, 11
        GIVE_BACK 1, MBP_OWNER_ALU
        CLEAR_WAIT MBP_VALU_BASE

# ============================================================================
# MAC cluster
# ============================================================================

# COPY of 64 steps whose first store is refused, with queued COPYs behind it
        .macro  MAC_STORE_CASE queued
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        LEND    6, MBP_OWNER_MAC
        li      a0, 256
        li      a1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMAC    MOP_COPY, 0
        MAC_QUEUE \queued, MOP_COPY, 0
        STATUS_READS READS
        GIVE_BACK 6, MBP_OWNER_MAC
        CLEAR_WAIT MBP_VMAC_BASE
        .endm

# A MAG2 of 16 steps on bank 7, then a COPY whose first read is refused,
# with queued COPYs behind it
        .macro  MAC_READ_CASE queued
        VMCFG   CFG_A0, DESC0(0, 7, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        VMCFG   CFG_POST, 0
        LEND    4, MBP_OWNER_MAC
        li      a0, 64
        li      a1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMAC    MOP_MAG2, 0
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        li      a0, 256
        VMAC    MOP_COPY, 0
        MAC_QUEUE \queued, MOP_COPY, 0
        STATUS_READS READS
        GIVE_BACK 4, MBP_OWNER_MAC
        CLEAR_WAIT MBP_VMAC_BASE
        .endm

# The same, with the COPY pushed one cycle late, so that the MAG2 retires
# in F+1
        .macro  MAC_RETIRE_NEXT
        VMCFG   CFG_A0, DESC0(0, 7, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        VMCFG   CFG_POST, 0
        LEND    4, MBP_OWNER_MAC
        li      a0, 64
        li      a1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMAC    MOP_MAG2, 0
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        li      a0, 256
        .rept   14
        nop
        .endr
        VMAC    MOP_COPY, 0
        STATUS_READS READS
        GIVE_BACK 4, MBP_OWNER_MAC
        CLEAR_WAIT MBP_VMAC_BASE
        .endm

# A MAG2 of 16 steps, then a COPY with A and S on bank 4, with queued
# operations behind it
        .macro  MAC_CONFIG_CASE queued
        VMCFG   CFG_A0, DESC0(0, 7, LINEAR, 1)
        VMCFG   CFG_POST, 0
        li      a0, 64
        li      a1, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMAC    MOP_MAG2, 0
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(512, 4, LINEAR, 1)
        li      a0, 256
        VMAC    MOP_COPY, 0
        MAC_QUEUE \queued, MOP_COPY, 0
        STATUS_READS READS
        CLEAR_WAIT MBP_VMAC_BASE
        .endm

# BFLY4 streams on banks 4 and 5 into bank 6
        .macro  BFLY4_SETUP
        VMCFG   CFG_A0, DESC0_PAIRED(0, 4)
        VMCFG   CFG_A1, DESC1_PAIRED(5)
        VMCFG   CFG_B0, DESC0_PAIRED(0, 5)
        VMCFG   CFG_B1, DESC1_PAIRED(5)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        .endm

# BFLY4 of 16 butterflies whose first store is refused, with queued MAG2s
# behind it that start rule 5 holds
        .macro  BFLY4_STORE_CASE queued
        BFLY4_SETUP
        VMCFG   CFG_POST, 0
        LEND    6, MBP_OWNER_MAC
        li      a0, 16
        li      a1, BFLY_OPERAND(3, 0)
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMAC    MOP_BFLY4, 0
        VMCFG   CFG_A0, DESC0(0, 7, LINEAR, 1)
        li      a0, 8
        li      a1, 0
        MAC_QUEUE \queued, MOP_MAG2, 0
        STATUS_READS READS
        GIVE_BACK 6, MBP_OWNER_MAC
        CLEAR_WAIT MBP_VMAC_BASE
        .endm

# A MAG2 of 16 steps on bank 7, then a BFLY4 whose first read is refused,
# with a queued BFLY4 behind it
        .macro  BFLY4_READ_CASE queued
        BFLY4_SETUP
        VMCFG   CFG_POST, 0
        LEND    4, MBP_OWNER_MAC
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMCFG   CFG_A0, DESC0(0, 7, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VMAC    MOP_MAG2, 0
        VMCFG   CFG_A0, DESC0_PAIRED(0, 4)
        li      a0, 16
        li      a1, BFLY_OPERAND(3, 0)
        VMAC    MOP_BFLY4, 0
        MAC_QUEUE \queued, MOP_BFLY4, 0
        STATUS_READS READS
        GIVE_BACK 4, MBP_OWNER_MAC
        CLEAR_WAIT MBP_VMAC_BASE
        .endm

# A MAG2 of 16 steps, then a BFLY4 of an odd length, with a queued BFLY4
# behind it
        .macro  BFLY4_CONFIG_CASE queued
        BFLY4_SETUP
        VMCFG   CFG_POST, 0
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMCFG   CFG_A0, DESC0(0, 7, LINEAR, 1)
        li      a0, 64
        li      a1, 0
        VMAC    MOP_MAG2, 0
        VMCFG   CFG_A0, DESC0_PAIRED(0, 4)
        li      a0, 15
        li      a1, BFLY_OPERAND(3, 0)
        VMAC    MOP_BFLY4, 0
        li      a0, 16
        MAC_QUEUE \queued, MOP_BFLY4, 0
        STATUS_READS READS
        CLEAR_WAIT MBP_VMAC_BASE
        .endm

        MAC_STORE_CASE 0
        MAC_STORE_CASE 1
        MAC_STORE_CASE 3
        MAC_READ_CASE 0
        MAC_READ_CASE 1
        MAC_READ_CASE 2
        MAC_RETIRE_NEXT
        MAC_CONFIG_CASE 0
        MAC_CONFIG_CASE 1
        MAC_CONFIG_CASE 2
        BFLY4_STORE_CASE 0
        BFLY4_STORE_CASE 1
        BFLY4_STORE_CASE 3
        BFLY4_READ_CASE 0
        BFLY4_READ_CASE 1
        BFLY4_CONFIG_CASE 0
        BFLY4_CONFIG_CASE 1

# COPY of 2 steps whose second store is refused, so it retires before F
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        li      a0, 8
        li      a1, 0
        li      a2, MBP_XBAR_OWN_CMD
        li      a3, MBP_OWN_CMD(MBP_OWN_TRANSFER, 6, MBP_OWNER_MAC, MBP_OWNER_DMA)
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMAC    MOP_COPY, 0
        STATUS_READS 8
        sw      a3, 0(a2)
        STATUS_READS READS
        GIVE_BACK 6, MBP_OWNER_MAC
        CLEAR_WAIT MBP_VMAC_BASE

# Dropped push behind a refused COPY store
        VMCFG   CFG_A0, DESC0(0, 4, LINEAR, 1)
        VMCFG   CFG_S0, DESC0(0, 6, LINEAR, 1)
        LEND    6, MBP_OWNER_MAC
        li      a0, 256
        li      a1, 0
        la      s3, mac_dropped_done
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        VMAC    MOP_COPY, 0
        STATUS_READS 11
        VMAC    MOP_COPY, 0
        li      a0, 12
        j       mbp_exit
mac_dropped_done:
        EXPECT  s4, CAUSE_ILLEGAL, 13
        GIVE_BACK 6, MBP_OWNER_MAC
        CLEAR_WAIT MBP_VMAC_BASE

# Both clusters idle and clear
        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 20
        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)
        lw      t1, 0(t0)
        EXPECT  t1, 0, 21
        li      a0, 1
        mv      ra, s0
        ret

# ============================================================================
# Trap handler
# ============================================================================

# Status reads first, t0 still holding the address, then on at s3
handler:
        STATUS_READS 8
        csrr    s4, mcause
        csrw    mepc, s3
        mret
