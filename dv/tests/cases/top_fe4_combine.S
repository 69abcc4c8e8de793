# ============================================================================
# top_fe4_combine.S  Jobs that combine the four antennas of one index
# ============================================================================

#include "top_dfe_macros.inc"

        .equ    LOAD_LIST,      0x00001000
        .equ    SAVE_LIST,      0x00001100
        .equ    SEGMENTS,       8
        .equ    LOG2_LENGTH,    8
        .equ    LENGTH,         256
        .equ    COUNT_HI,       0x20
        .equ    RESULTS,        1024
        .equ    TRIGGER,        2

# Register use: s0 ALU operations pushed, s1 segment, s2 MAC operations
# pushed.
#
# Channels 0 and 2 write banks 0 and 1, channels 1 and 3 banks 2 and 3, at
# bases 0 for channels 0 and 1 and 256 for channels 2 and 3, so the sample
# of index n of every channel is at the same offset of segment n / 256.
# Channel 3 stores last, so its trigger on the last index of a segment
# starts a job that finds the segment complete on all four channels. The
# job takes both banks of the segment and
#   - sums the four antennas with three ALU ADDs into bank 6 at 256k,
#   - correlates each antenna with the reference in bank 7 by four MAC
#     CMACs into one accumulator, dumped into bank 5 at RESULTS + k.

        .text
        .globl  main
main:
        li      s0, 0
        li      s1, 0
        li      s2, 0

        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 5, 0, MBP_OWNER_ALU
        OWN     MBP_OWN_CLAIM, 6, 0, MBP_OWNER_ALU
        OWN_BANKS MBP_OWN_CLAIM, 0, 3, 0, MBP_OWNER_FE
        DFE_SETUP 0, 16, 0, DFE_BUFFER(0, 1, LOG2_LENGTH), 0, 0, COUNT_HI, 0xc1c1, 19
        DFE_SETUP 1, 15, 0, DFE_BUFFER(2, 3, LOG2_LENGTH), 0, 0, COUNT_HI, 0xc2c2, 19
        DFE_SETUP 2, 14, 0, DFE_BUFFER(0, 1, LOG2_LENGTH), 256, 0, COUNT_HI, 0xc3c3, 19
        DFE_SETUP 3, 13, 0, DFE_BUFFER(2, 3, LOG2_LENGTH), 256, 0, COUNT_HI, 0xc4c4, 19
        GROUP_RELEASE 0xF

# The reference goes in after the release, so the system bus decides no
# front-end cycle. The first segment takes far longer than the load.
        OWN     MBP_OWN_CLAIM, 7, 0, MBP_OWNER_DMA
        DMA_RUN LOAD_LIST, 2
        OWN     MBP_OWN_TRANSFER, 7, MBP_OWNER_DMA, MBP_OWNER_MAC
        call    arm_segment
idle:
        wfi
        j       idle

# ============================================================================
# Combining job
# ============================================================================

        .balign 4
job:
        GETREG  a5, MBP_EVT_JOB_LATE
        EXPECT  a5, 0, 3
        andi    a4, s1, 1
        addi    a5, a4, 2
        OWN_REG MBP_OWN_TRANSFER, a4, MBP_OWNER_FE, MBP_OWNER_ALU
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_FE, MBP_OWNER_ALU

# Channels 0 + 1 into bank 4, channels 2 + 3 into bank 5, their sum into
# bank 6 at 256k
        slli    a6, a4, 12
        slli    a7, a5, 12
        li      t3, 1 << 18
        or      t1, a6, t3
        .insn r 0x0b, 1, CFG_A0, x0, t1, x0
        or      t1, a7, t3
        .insn r 0x0b, 1, CFG_B0, x0, t1, x0
        li      t1, (4 << 12) | (1 << 18)
        .insn r 0x0b, 1, CFG_S0, x0, t1, x0
        li      a0, LENGTH
        li      a1, 0
        VALU    OP_ADD, LM_OPND
        ori     t1, a6, LENGTH
        or      t1, t1, t3
        .insn r 0x0b, 1, CFG_A0, x0, t1, x0
        ori     t1, a7, LENGTH
        or      t1, t1, t3
        .insn r 0x0b, 1, CFG_B0, x0, t1, x0
        li      t1, (5 << 12) | (1 << 18)
        .insn r 0x0b, 1, CFG_S0, x0, t1, x0
        VALU    OP_ADD, LM_OPND
        VCFG    CFG_A0, (4 << 12) | (1 << 18)
        VCFG    CFG_B0, (5 << 12) | (1 << 18)
        slli    t1, s1, LOG2_LENGTH
        li      t2, (6 << 12) | (1 << 18)
        or      t1, t1, t2
        .insn r 0x0b, 1, CFG_S0, x0, t1, x0
        VALU    OP_ADD, LM_OPND
        addi    s0, s0, 3
        li      t0, MBP_VSEQ_RETIRED(MBP_VALU_BASE)
1:      lw      t1, 0(t0)
        bltu    t1, s0, 1b

# Both segment banks and bank 5 on to the MAC cluster
        OWN_REG MBP_OWN_TRANSFER, a4, MBP_OWNER_ALU, MBP_OWNER_MAC
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_ALU, MBP_OWNER_MAC
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_ALU, MBP_OWNER_MAC

# One accumulator over the four antennas, dumped after the last
        VMCFG   CFG_POST, POST(0, 0)
        VMCFG   CFG_B0, (7 << 12) | (1 << 18)
        li      t3, 1 << 18
        or      t1, a6, t3
        .insn r 0x2b, 1, CFG_A0, x0, t1, x0
        li      a0, LENGTH
        li      a1, 0
        VMAC    MOP_CMAC, MAC_CLR | MAC_CONJ
        or      t1, a7, t3
        .insn r 0x2b, 1, CFG_A0, x0, t1, x0
        VMAC    MOP_CMAC, MAC_CONJ
        ori     t1, a6, LENGTH
        or      t1, t1, t3
        .insn r 0x2b, 1, CFG_A0, x0, t1, x0
        VMAC    MOP_CMAC, MAC_CONJ
        ori     t1, a7, LENGTH
        or      t1, t1, t3
        .insn r 0x2b, 1, CFG_A0, x0, t1, x0
        li      t1, (5 << 12) | (1 << 18) | RESULTS
        add     t1, t1, s1
        .insn r 0x2b, 1, CFG_S0, x0, t1, x0
        VMCFG   CFG_POST, POST(LENGTH, 12)
        VMAC    MOP_CMAC, MAC_CONJ
        addi    s2, s2, 4
        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)
2:      lw      t1, 0(t0)
        bltu    t1, s2, 2b
        OWN_REG MBP_OWN_TRANSFER, a4, MBP_OWNER_MAC, MBP_OWNER_FE
        OWN_REG MBP_OWN_TRANSFER, a5, MBP_OWNER_MAC, MBP_OWNER_FE
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_MAC, MBP_OWNER_ALU

        addi    s1, s1, 1
        li      t0, SEGMENTS
        bgeu    s1, t0, finish
        call    arm_segment
        wfi
        j       idle

# Trigger on channel 3 at the last index of segment s1
arm_segment:
        addi    a0, s1, 1
        slli    a0, a0, LOG2_LENGTH
        addi    a0, a0, -1
        li      t0, MBP_EVT_TRIG_INDEX_LO(TRIGGER)
        sw      a0, 0(t0)
        li      t1, COUNT_HI
        sw      t1, 4(t0)
        la      t1, job
        sw      t1, 8(t0)
        li      t1, (3 << 4) | MBP_EVT_TRIG_ARM
        sw      t1, -4(t0)
        ret

# ============================================================================
# End
# ============================================================================

finish:
        GROUP_HALT 0xF
        EXPECT_NO_OVERRUN 4
        GETREG  a3, MBP_EVT_LATE
        EXPECT  a3, 0, 5
        OWN     MBP_OWN_TRANSFER, 5, MBP_OWNER_ALU, MBP_OWNER_DMA
        OWN     MBP_OWN_TRANSFER, 6, MBP_OWNER_ALU, MBP_OWNER_DMA
        DMA_RUN SAVE_LIST, 6
        li      a0, 1
        j       mbp_exit

        DFE_LIBRARY
