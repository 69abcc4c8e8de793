/* ============================================================================
 * mbp_regs.h  Marbach-BBP register map for the host and the controller
 * ============================================================================ */
#ifndef MBP_REGS_H
#define MBP_REGS_H

/* Constants carry an unsigned suffix in C only, so assembly can include this file */
#ifdef __ASSEMBLER__
#define MBP_U(value) value
#else
#define MBP_U(value) value##u
#endif

/* Regions */
#define MBP_ITCM_BASE           MBP_U(0x00000)
#define MBP_ITCM_BYTES          MBP_U(0x10000)
#define MBP_DTCM_BASE           MBP_U(0x10000)
#define MBP_DTCM_BYTES          MBP_U(0x02000)
#define MBP_REG_BASE            MBP_U(0x20000)

/* Pages */
#define MBP_GLB_BASE            (MBP_REG_BASE + MBP_U(0x0000))
#define MBP_EVT_BASE            (MBP_REG_BASE + MBP_U(0x1000))
#define MBP_XBAR_BASE           (MBP_REG_BASE + MBP_U(0x2000))
#define MBP_DMA_BASE            (MBP_REG_BASE + MBP_U(0x3000))
#define MBP_VALU_BASE           (MBP_REG_BASE + MBP_U(0x4000))
#define MBP_VMAC_BASE           (MBP_REG_BASE + MBP_U(0x5000))
#define MBP_CGEN_BASE           (MBP_REG_BASE + MBP_U(0x6000))
#define MBP_DFE_BASE            (MBP_REG_BASE + MBP_U(0x7000))
#define MBP_MBX_BASE            (MBP_REG_BASE + MBP_U(0x8000))

/* GLB */
#define MBP_GLB_ID              (MBP_GLB_BASE + MBP_U(0x000))
#define MBP_GLB_BUILD           (MBP_GLB_BASE + MBP_U(0x004))
#define MBP_GLB_CTRL            (MBP_GLB_BASE + MBP_U(0x008))
#define MBP_GLB_STATUS          (MBP_GLB_BASE + MBP_U(0x00C))
#define MBP_GLB_VERSION         (MBP_GLB_BASE + MBP_U(0x010))
#define MBP_GLB_ID_VALUE        MBP_U(0x4D425001)
#define MBP_GLB_VERSION_VALUE   MBP_U(0x00000100)
#define MBP_GLB_CTRL_CORE_RST   (MBP_U(1) << 0)

/* EVT */
#define MBP_EVT_IRQ_STATUS      (MBP_EVT_BASE + MBP_U(0x000))
#define MBP_EVT_IRQ_EN_HOST     (MBP_EVT_BASE + MBP_U(0x004))
#define MBP_EVT_IRQ_EN_CTL      (MBP_EVT_BASE + MBP_U(0x008))
#define MBP_EVT_GUARD           (MBP_EVT_BASE + MBP_U(0x00C))
#define MBP_EVT_ARMED           (MBP_EVT_BASE + MBP_U(0x010))
#define MBP_EVT_MISSED          (MBP_EVT_BASE + MBP_U(0x014))
#define MBP_EVT_LATE            (MBP_EVT_BASE + MBP_U(0x018))
#define MBP_EVT_STALE           (MBP_EVT_BASE + MBP_U(0x01C))
#define MBP_EVT_JOB             (MBP_EVT_BASE + MBP_U(0x020))
#define MBP_EVT_JOB_LATE        (MBP_EVT_BASE + MBP_U(0x024))
#define MBP_EVT_TRIG_CFG(t)     (MBP_EVT_BASE + MBP_U(0x100) + MBP_U(16) * (t))
#define MBP_EVT_TRIG_INDEX_LO(t) (MBP_EVT_BASE + MBP_U(0x104) + MBP_U(16) * (t))
#define MBP_EVT_TRIG_INDEX_HI(t) (MBP_EVT_BASE + MBP_U(0x108) + MBP_U(16) * (t))
#define MBP_EVT_TRIG_ENTRY(t)   (MBP_EVT_BASE + MBP_U(0x10C) + MBP_U(16) * (t))
#define MBP_EVT_TRIG_ARM        (MBP_U(1) << 0)
#define MBP_EVT_TRIG_CHANNEL    (MBP_U(1) << 4)
#define MBP_EVT_TRIG_CHANNEL_SHIFT 4

/* Interrupt sources */
#define MBP_IRQ_ALU_FAULT       (MBP_U(1) << 0)
#define MBP_IRQ_MAC_FAULT       (MBP_U(1) << 1)
#define MBP_IRQ_DMA_DONE        (MBP_U(1) << 2)
#define MBP_IRQ_DMA_ERROR       (MBP_U(1) << 3)
#define MBP_IRQ_FE0_OVR         (MBP_U(1) << 4)
#define MBP_IRQ_FE1_OVR         (MBP_U(1) << 5)
#define MBP_IRQ_TRIG_MISS       (MBP_U(1) << 6)
#define MBP_IRQ_TRIG_LATE       (MBP_U(1) << 7)
#define MBP_IRQ_TRIG_STALE      (MBP_U(1) << 8)
#define MBP_IRQ_H2C_BELL        (MBP_U(1) << 9)
#define MBP_IRQ_C2H_BELL        (MBP_U(1) << 10)
#define MBP_IRQ_MAC_FIFO        (MBP_U(1) << 11)
#define MBP_IRQ_FE2_OVR         (MBP_U(1) << 12)
#define MBP_IRQ_FE3_OVR         (MBP_U(1) << 13)

/* XBAR */
#define MBP_XBAR_OWN_CMD        (MBP_XBAR_BASE + MBP_U(0x000))
#define MBP_XBAR_OWN_TABLE      (MBP_XBAR_BASE + MBP_U(0x004))
#define MBP_XBAR_RD_COUNT(b)    (MBP_XBAR_BASE + MBP_U(0x040) + MBP_U(8) * (b))
#define MBP_XBAR_WR_COUNT(b)    (MBP_XBAR_BASE + MBP_U(0x044) + MBP_U(8) * (b))
#define MBP_OWN_CLAIM           MBP_U(0)
#define MBP_OWN_RELEASE         MBP_U(1)
#define MBP_OWN_TRANSFER        MBP_U(2)
#define MBP_OWNER_NONE          MBP_U(0)
#define MBP_OWNER_ALU           MBP_U(1)
#define MBP_OWNER_MAC           MBP_U(2)
#define MBP_OWNER_DMA           MBP_U(3)
#define MBP_OWNER_FE            MBP_U(4)
#define MBP_OWN_CMD(op, bank, named, new_owner) \
  (((op) & MBP_U(3)) | (((bank) & MBP_U(7)) << 4) | (((named) & MBP_U(7)) << 8) | (((new_owner) & MBP_U(7)) << 12))

/* DMA */
#define MBP_DMA_CTRL            (MBP_DMA_BASE + MBP_U(0x000))
#define MBP_DMA_HEAD            (MBP_DMA_BASE + MBP_U(0x004))
#define MBP_DMA_STATUS          (MBP_DMA_BASE + MBP_U(0x008))
#define MBP_DMA_CUR_DESC        (MBP_DMA_BASE + MBP_U(0x00C))
#define MBP_DMA_ERR_DESC        (MBP_DMA_BASE + MBP_U(0x010))
#define MBP_DMA_DONE_COUNT      (MBP_DMA_BASE + MBP_U(0x014))
#define MBP_DMA_CTRL_START      (MBP_U(1) << 0)
#define MBP_DMA_CTRL_ABORT      (MBP_U(1) << 1)
#define MBP_DMA_STATUS_BUSY     (MBP_U(1) << 0)
#define MBP_DMA_STATUS_DONE     (MBP_U(1) << 1)
#define MBP_DMA_STATUS_ERROR    (MBP_U(1) << 2)
#define MBP_DMA_STATUS_CAUSE(s) (((s) >> 4) & MBP_U(7))
#define MBP_DMA_DESC_W3_SAVE    (MBP_U(1) << 0)
#define MBP_DMA_DESC_W3_IRQ     (MBP_U(1) << 1)
#define MBP_DMA_DESC_W3_LAST    (MBP_U(1) << 2)
#define MBP_DMA_DESC_W2(bank, offset, rows) \
  (((offset) & MBP_U(0xFFF)) | (((bank) & MBP_U(7)) << 12) | (((rows) & MBP_U(0x7FF)) << 16))

/* VALU and VMAC */
#define MBP_VSEQ_STATUS(base)   ((base) + MBP_U(0x000))
#define MBP_VSEQ_FAULT_PC(base) ((base) + MBP_U(0x004))
#define MBP_VSEQ_CTRL(base)     ((base) + MBP_U(0x008))
#define MBP_VSEQ_RETIRED(base)  ((base) + MBP_U(0x00C))
#define MBP_VSEQ_ACC_OVF(base)  ((base) + MBP_U(0x010))
#define MBP_VMAC_RES_MAX        (MBP_VMAC_BASE + MBP_U(0x020))
#define MBP_VMAC_RES_INDEX      (MBP_VMAC_BASE + MBP_U(0x024))
#define MBP_VMAC_RES_STATUS     (MBP_VMAC_BASE + MBP_U(0x028))
#define MBP_VSEQ_STATUS_FAULT   (MBP_U(1) << 0)
#define MBP_VSEQ_STATUS_BUSY    (MBP_U(1) << 1)
#define MBP_VSEQ_CTRL_CLEAR     (MBP_U(1) << 0)

/* CGEN, context c */
#define MBP_CGEN_CTX(c)         (MBP_CGEN_BASE + MBP_U(64) * (c))
#define MBP_CGEN_POLY_A(c)      (MBP_CGEN_CTX(c) + MBP_U(0x00))
#define MBP_CGEN_POLY_B(c)      (MBP_CGEN_CTX(c) + MBP_U(0x04))
#define MBP_CGEN_STATE_A(c)     (MBP_CGEN_CTX(c) + MBP_U(0x08))
#define MBP_CGEN_STATE_B(c)     (MBP_CGEN_CTX(c) + MBP_U(0x0C))
#define MBP_CGEN_MASK_AI(c)     (MBP_CGEN_CTX(c) + MBP_U(0x10))
#define MBP_CGEN_MASK_BI(c)     (MBP_CGEN_CTX(c) + MBP_U(0x14))
#define MBP_CGEN_MASK_AQ(c)     (MBP_CGEN_CTX(c) + MBP_U(0x18))
#define MBP_CGEN_MASK_BQ(c)     (MBP_CGEN_CTX(c) + MBP_U(0x1C))
#define MBP_CGEN_OVSF(c)        (MBP_CGEN_CTX(c) + MBP_U(0x20))
#define MBP_CGEN_JUMP_A(c)      (MBP_CGEN_CTX(c) + MBP_U(0x24))
#define MBP_CGEN_JUMP_B(c)      (MBP_CGEN_CTX(c) + MBP_U(0x28))
#define MBP_CGEN_JUMP_N(c)      (MBP_CGEN_CTX(c) + MBP_U(0x2C))
#define MBP_CGEN_CFG(c)         (MBP_CGEN_CTX(c) + MBP_U(0x30))

/* DFE, channel ch */
#define MBP_DFE_CH(ch)          (MBP_DFE_BASE + MBP_U(256) * (ch))
#define MBP_DFE_CTRL(ch)        (MBP_DFE_CH(ch) + MBP_U(0x00))
#define MBP_DFE_TAPS(ch)        (MBP_DFE_CH(ch) + MBP_U(0x04))
#define MBP_DFE_BUF(ch)         (MBP_DFE_CH(ch) + MBP_U(0x08))
#define MBP_DFE_BUF_BASE(ch)    (MBP_DFE_CH(ch) + MBP_U(0x0C))
#define MBP_DFE_COUNT_LO(ch)    (MBP_DFE_CH(ch) + MBP_U(0x10))
#define MBP_DFE_COUNT_HI(ch)    (MBP_DFE_CH(ch) + MBP_U(0x14))
#define MBP_DFE_STATUS(ch)      (MBP_DFE_CH(ch) + MBP_U(0x18))
#define MBP_DFE_LOST_LO(ch)     (MBP_DFE_CH(ch) + MBP_U(0x1C))
#define MBP_DFE_LOST_HI(ch)     (MBP_DFE_CH(ch) + MBP_U(0x20))
#define MBP_DFE_COEF(ch, k)     (MBP_DFE_CH(ch) + MBP_U(0x40) + MBP_U(4) * (k))
#define MBP_DFE_RS_CTRL(ch)     (MBP_DFE_CH(ch) + MBP_U(0xE0))
#define MBP_DFE_RS_STEP(ch)     (MBP_DFE_CH(ch) + MBP_U(0xE4))
#define MBP_DFE_RS_TAU0(ch)     (MBP_DFE_CH(ch) + MBP_U(0xE8))
#define MBP_DFE_RS_TIME_INT(ch) (MBP_DFE_CH(ch) + MBP_U(0xEC))
#define MBP_DFE_RS_TIME_FRAC(ch) (MBP_DFE_CH(ch) + MBP_U(0xF0))
#define MBP_DFE_RS_ENABLE       (MBP_U(1) << 0)
#define MBP_DFE_RS_STEP_UNITY   MBP_U(0x80000000)

/* DFE, group registers */
#define MBP_DFE_GROUP_CTRL      (MBP_DFE_BASE + MBP_U(0x400))
#define MBP_DFE_GROUP_MASK      (MBP_DFE_BASE + MBP_U(0x404))
#define MBP_DFE_GROUP_STEP      (MBP_DFE_BASE + MBP_U(0x408))
#define MBP_DFE_GROUP_ENABLE    (MBP_U(1) << 8)
#define MBP_DFE_GROUP_RESET     (MBP_U(1) << 9)
#define MBP_DFE_GROUP_WR_ENABLE (MBP_U(1) << 12)
#define MBP_DFE_GROUP_WR_RESET  (MBP_U(1) << 13)

/* MBX */
#define MBP_MBX_H2C_MSG(i)      (MBP_MBX_BASE + MBP_U(0x00) + MBP_U(4) * (i))
#define MBP_MBX_C2H_MSG(i)      (MBP_MBX_BASE + MBP_U(0x10) + MBP_U(4) * (i))
#define MBP_MBX_H2C_BELL        (MBP_MBX_BASE + MBP_U(0x20))
#define MBP_MBX_C2H_BELL        (MBP_MBX_BASE + MBP_U(0x24))

/* Vector instructions: configuration indices and descriptor fields */
#define MBP_VCFG_DESC_A0        MBP_U(0)
#define MBP_VCFG_DESC_A1        MBP_U(1)
#define MBP_VCFG_DESC_B0        MBP_U(2)
#define MBP_VCFG_DESC_B1        MBP_U(3)
#define MBP_VCFG_DESC_S0        MBP_U(4)
#define MBP_VCFG_DESC_S1        MBP_U(5)
#define MBP_VCFG_POST           MBP_U(6)
#define MBP_VCFG_CODE           MBP_U(7)
#define MBP_VCFG_CTXBASE        MBP_U(8)
#define MBP_DESC0(offset, bank, mode, stride) \
  (((offset) & MBP_U(0xFFF)) | (((bank) & MBP_U(7)) << 12) | (((mode) & MBP_U(3)) << 16) | (((stride) & MBP_U(0xFFF)) << 18))
#define MBP_DESC1_CIRC(cbase, clen) (((cbase) & MBP_U(0xFFF)) | (((clen) & MBP_U(0x1FFF)) << 16))
#define MBP_DESC1_BITREV(span)  (((span) & MBP_U(0xF)) << 16)
#define MBP_DESC1_PAIRED(log2j) (((log2j) & MBP_U(0xF)) << 16)
#define MBP_POST(period, shift) (((period) & MBP_U(0x1FFF)) | (((shift) & MBP_U(0x1F)) << 16))
#define MBP_AMODE_LINEAR        MBP_U(0)
#define MBP_AMODE_CIRC          MBP_U(1)
#define MBP_AMODE_BITREV        MBP_U(2)
#define MBP_AMODE_PAIRED        MBP_U(3)
#define MBP_ALU_CORR            MBP_U(0)
#define MBP_ALU_DESCR           MBP_U(1)
#define MBP_ALU_ADD             MBP_U(2)
#define MBP_ALU_SUB             MBP_U(3)
#define MBP_ALU_MAX             MBP_U(4)
#define MBP_ALU_MIN             MBP_U(5)
#define MBP_ALU_THR             MBP_U(6)
#define MBP_LOAD_ONE            MBP_U(0)
#define MBP_LOAD_TWO            MBP_U(1)
#define MBP_LOAD_OPND           MBP_U(2)
#define MBP_LOAD_BCAST          MBP_U(3)
#define MBP_CSRC_INSTR          MBP_U(0)
#define MBP_CSRC_CTX            MBP_U(1)
#define MBP_CSRC_CTXB           MBP_U(2)
#define MBP_CSRC_COMP           MBP_U(3)
#define MBP_MAC_CMAC            MBP_U(0)
#define MBP_MAC_CMUL            MBP_U(1)
#define MBP_MAC_MAG2            MBP_U(2)
#define MBP_MAC_SEARCH          MBP_U(3)
#define MBP_MAC_BFLY            MBP_U(4)
#define MBP_MAC_COPY            MBP_U(5)
#define MBP_MAC_BFLY4           MBP_U(6)
#define MBP_MAC_MOD_CONJ        MBP_U(1)
#define MBP_MAC_MOD_CLR         MBP_U(2)
#define MBP_BFLY_OPND(stage, n0) (((stage) & MBP_U(0xF)) | (((n0) & MBP_U(0x1FF)) << 16))
#define MBP_VMOD(load, csrc, clr) (((load) & MBP_U(3)) | (((csrc) & MBP_U(3)) << 2) | (((clr) & MBP_U(1)) << 4))

#endif
