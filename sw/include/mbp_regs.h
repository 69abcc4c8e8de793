/* ============================================================================
 * mbp_regs.h  Marbach-BBP register map for the host and the controller
 * ============================================================================ */
#ifndef MBP_REGS_H
#define MBP_REGS_H

/* Regions */
#define MBP_ITCM_BASE           0x00000u
#define MBP_ITCM_BYTES          0x10000u
#define MBP_DTCM_BASE           0x10000u
#define MBP_DTCM_BYTES          0x02000u
#define MBP_REG_BASE            0x20000u

/* Pages */
#define MBP_GLB_BASE            (MBP_REG_BASE + 0x0000u)
#define MBP_EVT_BASE            (MBP_REG_BASE + 0x1000u)
#define MBP_XBAR_BASE           (MBP_REG_BASE + 0x2000u)
#define MBP_DMA_BASE            (MBP_REG_BASE + 0x3000u)
#define MBP_VALU_BASE           (MBP_REG_BASE + 0x4000u)
#define MBP_VMAC_BASE           (MBP_REG_BASE + 0x5000u)
#define MBP_CGEN_BASE           (MBP_REG_BASE + 0x6000u)
#define MBP_DFE_BASE            (MBP_REG_BASE + 0x7000u)
#define MBP_MBX_BASE            (MBP_REG_BASE + 0x8000u)

/* GLB */
#define MBP_GLB_ID              (MBP_GLB_BASE + 0x000u)
#define MBP_GLB_BUILD           (MBP_GLB_BASE + 0x004u)
#define MBP_GLB_CTRL            (MBP_GLB_BASE + 0x008u)
#define MBP_GLB_STATUS          (MBP_GLB_BASE + 0x00Cu)
#define MBP_GLB_ID_VALUE        0x4D425001u
#define MBP_GLB_CTRL_CORE_RST   (1u << 0)

/* EVT */
#define MBP_EVT_IRQ_STATUS      (MBP_EVT_BASE + 0x000u)
#define MBP_EVT_IRQ_EN_HOST     (MBP_EVT_BASE + 0x004u)
#define MBP_EVT_IRQ_EN_CTL      (MBP_EVT_BASE + 0x008u)
#define MBP_EVT_GUARD           (MBP_EVT_BASE + 0x00Cu)
#define MBP_EVT_ARMED           (MBP_EVT_BASE + 0x010u)
#define MBP_EVT_MISSED          (MBP_EVT_BASE + 0x014u)
#define MBP_EVT_LATE            (MBP_EVT_BASE + 0x018u)
#define MBP_EVT_STALE           (MBP_EVT_BASE + 0x01Cu)
#define MBP_EVT_JOB             (MBP_EVT_BASE + 0x020u)
#define MBP_EVT_JOB_LATE        (MBP_EVT_BASE + 0x024u)
#define MBP_EVT_TRIG_CFG(t)     (MBP_EVT_BASE + 0x100u + 16u * (t))
#define MBP_EVT_TRIG_INDEX_LO(t) (MBP_EVT_BASE + 0x104u + 16u * (t))
#define MBP_EVT_TRIG_INDEX_HI(t) (MBP_EVT_BASE + 0x108u + 16u * (t))
#define MBP_EVT_TRIG_ENTRY(t)   (MBP_EVT_BASE + 0x10Cu + 16u * (t))
#define MBP_EVT_TRIG_ARM        (1u << 0)
#define MBP_EVT_TRIG_CHANNEL    (1u << 4)

/* Interrupt sources */
#define MBP_IRQ_ALU_FAULT       (1u << 0)
#define MBP_IRQ_MAC_FAULT       (1u << 1)
#define MBP_IRQ_DMA_DONE        (1u << 2)
#define MBP_IRQ_DMA_ERROR       (1u << 3)
#define MBP_IRQ_FE0_OVR         (1u << 4)
#define MBP_IRQ_FE1_OVR         (1u << 5)
#define MBP_IRQ_TRIG_MISS       (1u << 6)
#define MBP_IRQ_TRIG_LATE       (1u << 7)
#define MBP_IRQ_TRIG_STALE      (1u << 8)
#define MBP_IRQ_H2C_BELL        (1u << 9)
#define MBP_IRQ_C2H_BELL        (1u << 10)
#define MBP_IRQ_MAC_FIFO        (1u << 11)

/* XBAR */
#define MBP_XBAR_OWN_CMD        (MBP_XBAR_BASE + 0x000u)
#define MBP_XBAR_OWN_TABLE      (MBP_XBAR_BASE + 0x004u)
#define MBP_XBAR_RD_COUNT(b)    (MBP_XBAR_BASE + 0x040u + 8u * (b))
#define MBP_XBAR_WR_COUNT(b)    (MBP_XBAR_BASE + 0x044u + 8u * (b))
#define MBP_OWN_CLAIM           0u
#define MBP_OWN_RELEASE         1u
#define MBP_OWN_TRANSFER        2u
#define MBP_OWNER_NONE          0u
#define MBP_OWNER_ALU           1u
#define MBP_OWNER_MAC           2u
#define MBP_OWNER_DMA           3u
#define MBP_OWNER_FE            4u
#define MBP_OWN_CMD(op, bank, named, new_owner) \
  (((op) & 3u) | (((bank) & 7u) << 4) | (((named) & 7u) << 8) | (((new_owner) & 7u) << 12))

/* DMA */
#define MBP_DMA_CTRL            (MBP_DMA_BASE + 0x000u)
#define MBP_DMA_HEAD            (MBP_DMA_BASE + 0x004u)
#define MBP_DMA_STATUS          (MBP_DMA_BASE + 0x008u)
#define MBP_DMA_CUR_DESC        (MBP_DMA_BASE + 0x00Cu)
#define MBP_DMA_ERR_DESC        (MBP_DMA_BASE + 0x010u)
#define MBP_DMA_DONE_COUNT      (MBP_DMA_BASE + 0x014u)
#define MBP_DMA_CTRL_START      (1u << 0)
#define MBP_DMA_CTRL_ABORT      (1u << 1)
#define MBP_DMA_STATUS_BUSY     (1u << 0)
#define MBP_DMA_STATUS_DONE     (1u << 1)
#define MBP_DMA_STATUS_ERROR    (1u << 2)
#define MBP_DMA_STATUS_CAUSE(s) (((s) >> 4) & 7u)
#define MBP_DMA_DESC_W3_SAVE    (1u << 0)
#define MBP_DMA_DESC_W3_IRQ     (1u << 1)
#define MBP_DMA_DESC_W3_LAST    (1u << 2)
#define MBP_DMA_DESC_W2(bank, offset, rows) \
  (((offset) & 0xFFFu) | (((bank) & 7u) << 12) | (((rows) & 0x7FFu) << 16))

/* VALU and VMAC */
#define MBP_VSEQ_STATUS(base)   ((base) + 0x000u)
#define MBP_VSEQ_FAULT_PC(base) ((base) + 0x004u)
#define MBP_VSEQ_CTRL(base)     ((base) + 0x008u)
#define MBP_VSEQ_RETIRED(base)  ((base) + 0x00Cu)
#define MBP_VSEQ_ACC_OVF(base)  ((base) + 0x010u)
#define MBP_VMAC_RES_MAX        (MBP_VMAC_BASE + 0x020u)
#define MBP_VMAC_RES_INDEX      (MBP_VMAC_BASE + 0x024u)
#define MBP_VMAC_RES_STATUS     (MBP_VMAC_BASE + 0x028u)
#define MBP_VSEQ_STATUS_FAULT   (1u << 0)
#define MBP_VSEQ_STATUS_BUSY    (1u << 1)
#define MBP_VSEQ_CTRL_CLEAR     (1u << 0)

/* CGEN, context c */
#define MBP_CGEN_CTX(c)         (MBP_CGEN_BASE + 64u * (c))
#define MBP_CGEN_POLY_A(c)      (MBP_CGEN_CTX(c) + 0x00u)
#define MBP_CGEN_POLY_B(c)      (MBP_CGEN_CTX(c) + 0x04u)
#define MBP_CGEN_STATE_A(c)     (MBP_CGEN_CTX(c) + 0x08u)
#define MBP_CGEN_STATE_B(c)     (MBP_CGEN_CTX(c) + 0x0Cu)
#define MBP_CGEN_MASK_AI(c)     (MBP_CGEN_CTX(c) + 0x10u)
#define MBP_CGEN_MASK_BI(c)     (MBP_CGEN_CTX(c) + 0x14u)
#define MBP_CGEN_MASK_AQ(c)     (MBP_CGEN_CTX(c) + 0x18u)
#define MBP_CGEN_MASK_BQ(c)     (MBP_CGEN_CTX(c) + 0x1Cu)
#define MBP_CGEN_OVSF(c)        (MBP_CGEN_CTX(c) + 0x20u)
#define MBP_CGEN_JUMP_A(c)      (MBP_CGEN_CTX(c) + 0x24u)
#define MBP_CGEN_JUMP_B(c)      (MBP_CGEN_CTX(c) + 0x28u)
#define MBP_CGEN_JUMP_N(c)      (MBP_CGEN_CTX(c) + 0x2Cu)
#define MBP_CGEN_CFG(c)         (MBP_CGEN_CTX(c) + 0x30u)

/* DFE, channel ch */
#define MBP_DFE_CH(ch)          (MBP_DFE_BASE + 256u * (ch))
#define MBP_DFE_CTRL(ch)        (MBP_DFE_CH(ch) + 0x00u)
#define MBP_DFE_TAPS(ch)        (MBP_DFE_CH(ch) + 0x04u)
#define MBP_DFE_BUF(ch)         (MBP_DFE_CH(ch) + 0x08u)
#define MBP_DFE_BUF_BASE(ch)    (MBP_DFE_CH(ch) + 0x0Cu)
#define MBP_DFE_COUNT_LO(ch)    (MBP_DFE_CH(ch) + 0x10u)
#define MBP_DFE_COUNT_HI(ch)    (MBP_DFE_CH(ch) + 0x14u)
#define MBP_DFE_STATUS(ch)      (MBP_DFE_CH(ch) + 0x18u)
#define MBP_DFE_LOST_LO(ch)     (MBP_DFE_CH(ch) + 0x1Cu)
#define MBP_DFE_LOST_HI(ch)     (MBP_DFE_CH(ch) + 0x20u)
#define MBP_DFE_COEF(ch, k)     (MBP_DFE_CH(ch) + 0x40u + 4u * (k))

/* MBX */
#define MBP_MBX_H2C_MSG(i)      (MBP_MBX_BASE + 0x00u + 4u * (i))
#define MBP_MBX_C2H_MSG(i)      (MBP_MBX_BASE + 0x10u + 4u * (i))
#define MBP_MBX_H2C_BELL        (MBP_MBX_BASE + 0x20u)
#define MBP_MBX_C2H_BELL        (MBP_MBX_BASE + 0x24u)

/* Vector instructions: configuration indices and descriptor fields */
#define MBP_VCFG_DESC_A0        0u
#define MBP_VCFG_DESC_A1        1u
#define MBP_VCFG_DESC_B0        2u
#define MBP_VCFG_DESC_B1        3u
#define MBP_VCFG_DESC_S0        4u
#define MBP_VCFG_DESC_S1        5u
#define MBP_VCFG_POST           6u
#define MBP_VCFG_CODE           7u
#define MBP_VCFG_CTXBASE        8u
#define MBP_DESC0(offset, bank, mode, stride) \
  (((offset) & 0xFFFu) | (((bank) & 7u) << 12) | (((mode) & 3u) << 16) | (((stride) & 0xFFFu) << 18))
#define MBP_DESC1_CIRC(cbase, clen) (((cbase) & 0xFFFu) | (((clen) & 0x1FFFu) << 16))
#define MBP_DESC1_BITREV(span)  (((span) & 0xFu) << 16)
#define MBP_POST(period, shift) (((period) & 0x1FFFu) | (((shift) & 0x1Fu) << 16))
#define MBP_AMODE_LINEAR        0u
#define MBP_AMODE_CIRC          1u
#define MBP_AMODE_BITREV        2u
#define MBP_ALU_CORR            0u
#define MBP_ALU_DESCR           1u
#define MBP_ALU_ADD             2u
#define MBP_ALU_SUB             3u
#define MBP_ALU_MAX             4u
#define MBP_ALU_MIN             5u
#define MBP_ALU_THR             6u
#define MBP_LOAD_ONE            0u
#define MBP_LOAD_TWO            1u
#define MBP_LOAD_OPND           2u
#define MBP_LOAD_BCAST          3u
#define MBP_CSRC_INSTR          0u
#define MBP_CSRC_CTX            1u
#define MBP_CSRC_CTXB           2u
#define MBP_CSRC_COMP           3u
#define MBP_VMOD(load, csrc, clr) (((load) & 3u) | (((csrc) & 3u) << 2) | (((clr) & 1u) << 4))

#endif
