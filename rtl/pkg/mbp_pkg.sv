// ============================================================================
// mbp_pkg.sv  Shared widths, encodings and register map
// ============================================================================

package mbp_pkg;

  // ==========================================================================
  // Global widths
  // ==========================================================================
  localparam int unsigned XLEN = 32;
  localparam int unsigned SAMPLE_W = 32;
  localparam int unsigned IQ_W = 16;
  localparam int unsigned HOST_AW = 18;
  localparam int unsigned AXI_AW = 32;
  localparam int unsigned AXI_DW = 128;
  localparam int unsigned AXI_IDW = 4;
  localparam int unsigned REG_AW = 16;
  localparam int unsigned PAGE_AW = 12;
  localparam int unsigned ITCM_AW = 16;
  localparam int unsigned DTCM_AW = 13;

  // Sample memory
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BANK_SAMPLES = 4096;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned SUBBLOCKS = 4;
  localparam int unsigned SUB_DEPTH = 1024;
  localparam int unsigned SUB_AW = 10;
  localparam int unsigned ROW_W = SUBBLOCKS * SAMPLE_W;
  localparam int unsigned BANK_READ_LATENCY = 3;
  localparam int unsigned STRIDE_W = 12;
  localparam int unsigned CLEN_W = 13;
  localparam int unsigned SPAN_W = 4;

  // Vector instructions
  localparam int unsigned VLEN_MIN = 2;
  localparam int unsigned VLEN_MAX = 4096;
  localparam int unsigned VLEN_W = 13;
  localparam int unsigned VQ_DEPTH = 4;
  localparam int unsigned PERIOD_W = 13;
  localparam int unsigned POST_SHIFT_W = 5;
  localparam int unsigned PROD_SHIFT_MAX = 4;

  // ALU cluster
  localparam int unsigned ALU_LANES = 8;
  localparam int unsigned ALU_ACCS = 8;
  localparam int unsigned ALU_ACC_W = 32;
  localparam int unsigned CODE_W = 3;
  localparam int unsigned NUM_CTX = 8;
  localparam int unsigned CTX_W = 3;
  localparam int unsigned CHIPS_PER_STEP = 4;
  localparam int unsigned BCAST_TAPS = 8;

  // MAC cluster
  localparam int unsigned MAC_LANES = 4;
  localparam int unsigned MAC_ACC_W = 40;
  localparam int unsigned RESULT_FIFO_DEPTH = 8;

  // Front end and triggers
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned SAMPLE_INDEX_W = 48;
  localparam int unsigned NUM_TRIGGERS = 16;
  localparam int unsigned TRIG_W = 4;
  localparam int unsigned FIR_MAX_TAPS = 64;
  localparam int unsigned FIR_COEF_W = 16;
  localparam int unsigned FIR_MULTS = 6;
  localparam int unsigned CYCLES_PER_SAMPLE = 6;
  localparam int unsigned JOB_START_DELAY = 9;

  // DMA
  localparam int unsigned DMA_MAX_OUTSTANDING = 8;
  localparam int unsigned DMA_MAX_BEATS = 16;
  localparam int unsigned DMA_ROWS_W = 11;

  // ==========================================================================
  // Address map
  // ==========================================================================
  localparam logic [HOST_AW-1:0] ITCM_BASE = 18'h0_0000;
  localparam logic [HOST_AW-1:0] DTCM_BASE = 18'h1_0000;
  localparam logic [HOST_AW-1:0] REG_BASE = 18'h2_0000;
  localparam int unsigned ITCM_BYTES = 65536;
  localparam int unsigned DTCM_BYTES = 8192;

  // Register pages, REG_BASE + page * 4 KiB
  typedef enum logic [3:0] {
    PAGE_GLB  = 4'h0,
    PAGE_EVT  = 4'h1,
    PAGE_XBAR = 4'h2,
    PAGE_DMA  = 4'h3,
    PAGE_VALU = 4'h4,
    PAGE_VMAC = 4'h5,
    PAGE_CGEN = 4'h6,
    PAGE_DFE  = 4'h7,
    PAGE_MBX  = 4'h8
  } page_e;

  // ==========================================================================
  // Register offsets inside a page
  // ==========================================================================

  // GLB
  localparam logic [PAGE_AW-1:0] GLB_ID = 12'h000;
  localparam logic [PAGE_AW-1:0] GLB_BUILD = 12'h004;
  localparam logic [PAGE_AW-1:0] GLB_CTRL = 12'h008;
  localparam logic [PAGE_AW-1:0] GLB_STATUS = 12'h00C;
  localparam logic [PAGE_AW-1:0] GLB_VERSION = 12'h010;
  localparam logic [XLEN-1:0] GLB_ID_VALUE = 32'h4D42_5001;
  localparam logic [XLEN-1:0] GLB_VERSION_VALUE = 32'h0000_0100;
  localparam int unsigned GLB_CTRL_CORE_RST = 0;
  localparam int unsigned GLB_BUILD_DFE = 0;
  localparam int unsigned GLB_BUILD_CGEN = 1;
  localparam int unsigned GLB_BUILD_BFLY = 2;

  // EVT
  localparam logic [PAGE_AW-1:0] EVT_IRQ_STATUS = 12'h000;
  localparam logic [PAGE_AW-1:0] EVT_IRQ_EN_HOST = 12'h004;
  localparam logic [PAGE_AW-1:0] EVT_IRQ_EN_CTL = 12'h008;
  localparam logic [PAGE_AW-1:0] EVT_GUARD = 12'h00C;
  localparam logic [PAGE_AW-1:0] EVT_ARMED = 12'h010;
  localparam logic [PAGE_AW-1:0] EVT_MISSED = 12'h014;
  localparam logic [PAGE_AW-1:0] EVT_LATE = 12'h018;
  localparam logic [PAGE_AW-1:0] EVT_STALE = 12'h01C;
  localparam logic [PAGE_AW-1:0] EVT_JOB = 12'h020;
  localparam logic [PAGE_AW-1:0] EVT_JOB_LATE = 12'h024;
  localparam logic [PAGE_AW-1:0] EVT_TRIG_BASE = 12'h100;
  localparam int unsigned EVT_TRIG_STRIDE = 16;
  localparam logic [3:0] EVT_TRIG_CFG = 4'h0;
  localparam logic [3:0] EVT_TRIG_INDEX_LO = 4'h4;
  localparam logic [3:0] EVT_TRIG_INDEX_HI = 4'h8;
  localparam logic [3:0] EVT_TRIG_ENTRY = 4'hC;

  // Interrupt sources, bit positions of EVT_IRQ_STATUS and both enables
  typedef enum logic [3:0] {
    IRQ_ALU_FAULT = 4'd0,
    IRQ_MAC_FAULT = 4'd1,
    IRQ_DMA_DONE = 4'd2,
    IRQ_DMA_ERROR = 4'd3,
    IRQ_FE0_OVR = 4'd4,
    IRQ_FE1_OVR = 4'd5,
    IRQ_TRIG_MISS = 4'd6,
    IRQ_TRIG_LATE = 4'd7,
    IRQ_TRIG_STALE = 4'd8,
    IRQ_H2C_BELL = 4'd9,
    IRQ_C2H_BELL = 4'd10,
    IRQ_MAC_FIFO = 4'd11,
    IRQ_FE2_OVR = 4'd12,
    IRQ_FE3_OVR = 4'd13
  } irq_src_e;
  localparam int unsigned NUM_IRQ = 14;

  // XBAR
  localparam logic [PAGE_AW-1:0] XBAR_OWN_CMD = 12'h000;
  localparam logic [PAGE_AW-1:0] XBAR_OWN_TABLE = 12'h004;
  localparam logic [PAGE_AW-1:0] XBAR_COUNT_BASE = 12'h040;
  localparam int unsigned XBAR_COUNT_STRIDE = 8;

  // Ownership command fields of XBAR_OWN_CMD
  typedef enum logic [1:0] {
    OWN_CLAIM    = 2'd0,
    OWN_RELEASE  = 2'd1,
    OWN_TRANSFER = 2'd2,
    OWN_RSVD     = 2'd3
  } own_op_e;
  localparam int unsigned OWN_CMD_OP_LSB = 0;
  localparam int unsigned OWN_CMD_BANK_LSB = 4;
  localparam int unsigned OWN_CMD_NAMED_LSB = 8;
  localparam int unsigned OWN_CMD_NEW_LSB = 12;

  typedef enum logic [2:0] {
    OWNER_NONE = 3'd0,
    OWNER_ALU  = 3'd1,
    OWNER_MAC  = 3'd2,
    OWNER_DMA  = 3'd3,
    OWNER_FE   = 3'd4
  } owner_e;
  localparam int unsigned NUM_OWNERS = 5;

  // Crossbar ports
  typedef enum logic [3:0] {
    PORT_ALU_A = 4'd0,
    PORT_ALU_B = 4'd1,
    PORT_ALU_S = 4'd2,
    PORT_MAC_A = 4'd3,
    PORT_MAC_B = 4'd4,
    PORT_MAC_S = 4'd5,
    PORT_DMA   = 4'd6,
    PORT_FE0   = 4'd7,
    PORT_FE1   = 4'd8,
    PORT_FE2   = 4'd9,
    PORT_FE3   = 4'd10
  } port_e;
  localparam int unsigned NUM_PORTS = 11;
  localparam int unsigned PORT_W = 4;

  // DMA
  localparam logic [PAGE_AW-1:0] DMA_CTRL = 12'h000;
  localparam logic [PAGE_AW-1:0] DMA_HEAD = 12'h004;
  localparam logic [PAGE_AW-1:0] DMA_STATUS = 12'h008;
  localparam logic [PAGE_AW-1:0] DMA_CUR_DESC = 12'h00C;
  localparam logic [PAGE_AW-1:0] DMA_ERR_DESC = 12'h010;
  localparam logic [PAGE_AW-1:0] DMA_DONE_COUNT = 12'h014;
  localparam int unsigned DMA_CTRL_START = 0;
  localparam int unsigned DMA_CTRL_ABORT = 1;
  localparam int unsigned DMA_STATUS_BUSY = 0;
  localparam int unsigned DMA_STATUS_DONE = 1;
  localparam int unsigned DMA_STATUS_ERROR = 2;
  localparam int unsigned DMA_STATUS_CAUSE_LSB = 4;

  typedef enum logic [2:0] {
    DMA_CAUSE_NONE   = 3'd0,
    DMA_CAUSE_SLVERR = 3'd1,
    DMA_CAUSE_DECERR = 3'd2,
    DMA_CAUSE_BANK   = 3'd3,
    DMA_CAUSE_ABORT  = 3'd4,
    DMA_CAUSE_DESC   = 3'd5
  } dma_cause_e;

  // Descriptor in system memory, one 16-byte beat
  localparam int unsigned DESC_BYTES = 16;
  localparam int unsigned DESC_W2_OFFSET_LSB = 0;
  localparam int unsigned DESC_W2_BANK_LSB = 12;
  localparam int unsigned DESC_W2_ROWS_LSB = 16;
  localparam int unsigned DESC_W3_DIR = 0;
  localparam int unsigned DESC_W3_IRQ = 1;
  localparam int unsigned DESC_W3_LAST = 2;

  typedef enum logic {
    DMA_DIR_LOAD = 1'b0,
    DMA_DIR_SAVE = 1'b1
  } dma_dir_e;

  // Cluster sequencer pages (VALU and VMAC share the layout)
  localparam logic [PAGE_AW-1:0] VSEQ_STATUS = 12'h000;
  localparam logic [PAGE_AW-1:0] VSEQ_FAULT_PC = 12'h004;
  localparam logic [PAGE_AW-1:0] VSEQ_CTRL = 12'h008;
  localparam logic [PAGE_AW-1:0] VSEQ_RETIRED = 12'h00C;
  localparam logic [PAGE_AW-1:0] VSEQ_ACC_OVF = 12'h010;
  localparam logic [PAGE_AW-1:0] VMAC_RES_MAX = 12'h020;
  localparam logic [PAGE_AW-1:0] VMAC_RES_INDEX = 12'h024;
  localparam logic [PAGE_AW-1:0] VMAC_RES_STATUS = 12'h028;
  localparam int unsigned VSEQ_STATUS_FAULT = 0;
  localparam int unsigned VSEQ_STATUS_BUSY = 1;
  localparam int unsigned VSEQ_STATUS_CAUSE_LSB = 4;
  localparam int unsigned VSEQ_STATUS_LEVEL_LSB = 8;
  localparam int unsigned VSEQ_CTRL_CLEAR = 0;

  typedef enum logic [1:0] {
    VFAULT_NONE    = 2'd0,
    VFAULT_REFUSED = 2'd1,
    VFAULT_CONFIG  = 2'd2
  } vfault_e;

  // CGEN, one context every 64 bytes
  localparam int unsigned CGEN_CTX_STRIDE = 64;
  localparam logic [5:0] CGEN_POLY_A = 6'h00;
  localparam logic [5:0] CGEN_POLY_B = 6'h04;
  localparam logic [5:0] CGEN_STATE_A = 6'h08;
  localparam logic [5:0] CGEN_STATE_B = 6'h0C;
  localparam logic [5:0] CGEN_MASK_AI = 6'h10;
  localparam logic [5:0] CGEN_MASK_BI = 6'h14;
  localparam logic [5:0] CGEN_MASK_AQ = 6'h18;
  localparam logic [5:0] CGEN_MASK_BQ = 6'h1C;
  localparam logic [5:0] CGEN_OVSF = 6'h20;
  localparam logic [5:0] CGEN_JUMP_A = 6'h24;
  localparam logic [5:0] CGEN_JUMP_B = 6'h28;
  localparam logic [5:0] CGEN_JUMP_N = 6'h2C;
  localparam logic [5:0] CGEN_CFG = 6'h30;
  localparam int unsigned LFSR_MAX_W = 25;

  // DFE, one channel every 256 bytes
  localparam int unsigned DFE_CH_STRIDE = 256;
  localparam logic [7:0] DFE_CTRL = 8'h00;
  localparam logic [7:0] DFE_TAPS = 8'h04;
  localparam logic [7:0] DFE_BUF = 8'h08;
  localparam logic [7:0] DFE_BUF_BASE = 8'h0C;
  localparam logic [7:0] DFE_COUNT_LO = 8'h10;
  localparam logic [7:0] DFE_COUNT_HI = 8'h14;
  localparam logic [7:0] DFE_STATUS = 8'h18;
  localparam logic [7:0] DFE_LOST_LO = 8'h1C;
  localparam logic [7:0] DFE_LOST_HI = 8'h20;
  localparam logic [7:0] DFE_COEF_BASE = 8'h40;
  localparam int unsigned DFE_CTRL_ENABLE = 0;
  localparam int unsigned DFE_CTRL_RESET = 1;
  localparam int unsigned DFE_CTRL_DECIM_LSB = 2;

  // MBX
  localparam logic [PAGE_AW-1:0] MBX_H2C_MSG0 = 12'h000;
  localparam logic [PAGE_AW-1:0] MBX_C2H_MSG0 = 12'h010;
  localparam logic [PAGE_AW-1:0] MBX_H2C_BELL = 12'h020;
  localparam logic [PAGE_AW-1:0] MBX_C2H_BELL = 12'h024;
  localparam int unsigned MBX_WORDS = 4;

  // ==========================================================================
  // Controller
  // ==========================================================================
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_CUSTOM0 = 7'b0001011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_CUSTOM1 = 7'b0101011;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // Machine CSRs
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MCYCLEH = 12'hB80;
  localparam logic [11:0] CSR_MINSTRETH = 12'hB82;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;

  // Hardware loops, custom machine read/write CSRs
  localparam logic [11:0] CSR_LP0_START = 12'h7C0;
  localparam logic [11:0] CSR_LP0_END = 12'h7C1;
  localparam logic [11:0] CSR_LP0_COUNT = 12'h7C2;
  localparam logic [11:0] CSR_LP1_START = 12'h7C4;
  localparam logic [11:0] CSR_LP1_END = 12'h7C5;
  localparam logic [11:0] CSR_LP1_COUNT = 12'h7C6;
  localparam int unsigned NUM_HWLOOPS = 2;

  localparam logic [XLEN-1:0] MISA_VALUE = 32'h4000_1100;

  // Interrupt bits of mie and mip
  localparam int unsigned MIE_MEIE = 11;
  localparam int unsigned MIE_ALU_FAULT = 16;
  localparam int unsigned MIE_MAC_FAULT = 17;

  // Trap causes
  typedef enum logic [4:0] {
    EXC_FETCH_MISALIGN = 5'd0,
    EXC_FETCH_FAULT    = 5'd1,
    EXC_ILLEGAL        = 5'd2,
    EXC_BREAKPOINT     = 5'd3,
    EXC_LOAD_MISALIGN  = 5'd4,
    EXC_LOAD_FAULT     = 5'd5,
    EXC_STORE_MISALIGN = 5'd6,
    EXC_STORE_FAULT    = 5'd7,
    EXC_ECALL_M        = 5'd11
  } exc_cause_e;

  typedef enum logic [4:0] {
    INT_EXTERNAL  = 5'd11,
    INT_ALU_FAULT = 5'd16,
    INT_MAC_FAULT = 5'd17
  } int_cause_e;

  // ==========================================================================
  // Vector instruction encoding (custom-0 ALU, custom-1 MAC)
  // ==========================================================================
  typedef enum logic [2:0] {
    VCLASS_OP  = 3'b000,
    VCLASS_CFG = 3'b001
  } vclass_e;

  typedef enum logic [6:0] {
    ALU_CORR  = 7'd0,
    ALU_DESCR = 7'd1,
    ALU_ADD   = 7'd2,
    ALU_SUB   = 7'd3,
    ALU_MAX   = 7'd4,
    ALU_MIN   = 7'd5,
    ALU_THR   = 7'd6
  } alu_op_e;

  typedef enum logic [6:0] {
    MAC_CMAC   = 7'd0,
    MAC_CMUL   = 7'd1,
    MAC_MAG2   = 7'd2,
    MAC_SEARCH = 7'd3,
    MAC_BFLY   = 7'd4,
    MAC_COPY   = 7'd5,
    MAC_BFLY4  = 7'd6,
    MAC_DEMAP  = 7'd8
  } mac_op_e;

  // Modifier field in the rd slot, ALU
  typedef enum logic [1:0] {
    LOAD_ONE   = 2'd0,
    LOAD_TWO   = 2'd1,
    LOAD_OPND  = 2'd2,
    LOAD_BCAST = 2'd3
  } load_mode_e;

  typedef enum logic [1:0] {
    CSRC_INSTR = 2'd0,
    CSRC_CTX   = 2'd1,
    CSRC_CTXB  = 2'd2,
    CSRC_COMP  = 2'd3
  } code_src_e;

  localparam int unsigned VMOD_LOAD_LSB = 0;
  localparam int unsigned VMOD_CSRC_LSB = 2;
  localparam int unsigned VMOD_CLR = 4;
  localparam int unsigned VMOD_MAC_CONJ = 0;
  localparam int unsigned VMOD_MAC_CLR = 1;

  // Operand word (rs2 value) fields
  localparam int unsigned VOPND_CONJ = 31;
  localparam int unsigned VOPND_ROT_LSB = 0;
  localparam int unsigned VOPND_THR_W = 17;
  localparam int unsigned VOPND_PSHIFT_W = 3;
  localparam int unsigned VOPND_STAGE_W = 4;

  // DEMAP operand: constellation in bits 1:0, constant weight in bit 2
  typedef enum logic [1:0] {
    DEMAP_BPSK  = 2'd0,
    DEMAP_QPSK  = 2'd1,
    DEMAP_QAM16 = 2'd2,
    DEMAP_QAM64 = 2'd3
  } demap_const_e;

  localparam int unsigned VOPND_DEMAP_CONST_LSB = 0;
  localparam int unsigned VOPND_DEMAP_WCONST = 2;

  // Configuration registers (VCLASS_CFG, index in funct7)
  typedef enum logic [6:0] {
    VCFG_DESC_A0 = 7'd0,
    VCFG_DESC_A1 = 7'd1,
    VCFG_DESC_B0 = 7'd2,
    VCFG_DESC_B1 = 7'd3,
    VCFG_DESC_S0 = 7'd4,
    VCFG_DESC_S1 = 7'd5,
    VCFG_POST    = 7'd6,
    VCFG_CODE    = 7'd7,
    VCFG_CTXBASE = 7'd8,
    VCFG_DEMAP_SCALE = 7'd9,
    VCFG_DEMAP_WEIGHT = 7'd10
  } vcfg_e;

  // DEMAP_SCALE and DEMAP_WEIGHT fields
  localparam int unsigned DEMAP_AMP_W = 15;
  localparam int unsigned DEMAP_SHIFT_LSB = 16;
  localparam int unsigned DEMAP_SHIFT_W = 5;
  localparam int unsigned DEMAP_LLR_W = 8;

  // Stream descriptor word 0 and word 1 fields
  localparam int unsigned DESC0_OFFSET_LSB = 0;
  localparam int unsigned DESC0_BANK_LSB = 12;
  localparam int unsigned DESC0_MODE_LSB = 16;
  localparam int unsigned DESC0_STRIDE_LSB = 18;
  localparam int unsigned DESC1_CBASE_LSB = 0;
  localparam int unsigned DESC1_CLEN_LSB = 16;
  localparam int unsigned DESC1_SPAN_LSB = 16;
  localparam int unsigned POST_PERIOD_LSB = 0;
  localparam int unsigned POST_SHIFT_LSB = 16;

  typedef enum logic [1:0] {
    AMODE_LINEAR = 2'd0,
    AMODE_CIRC   = 2'd1,
    AMODE_BITREV = 2'd2,
    AMODE_PAIRED = 2'd3
  } amode_e;

  typedef struct packed {
    logic [1:0]          reserved_hi;
    logic [STRIDE_W-1:0] stride;
    amode_e              mode;
    logic                reserved_lo;
    logic [BANK_W-1:0]   bank;
    logic [OFFSET_W-1:0] offset;
  } desc_word0_t;

  // Stream descriptor as a port opens it
  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [STRIDE_W-1:0] stride;
    amode_e              mode;
    logic [OFFSET_W-1:0] cbase;
    logic [CLEN_W-1:0]   clen;
    logic [SPAN_W-1:0]   span;
  } stream_desc_t;

  // Element rates, elements per cycle as a step size and a step interval
  typedef enum logic [2:0] {
    RATE_4    = 3'd0,
    RATE_2    = 3'd1,
    RATE_1    = 3'd2,
    RATE_1_2  = 3'd3,
    RATE_1_4  = 3'd4,
    RATE_1_8  = 3'd5,
    RATE_1_16 = 3'd6
  } rate_e;

  // Short multiplier code: zero flag and rotation by i^r
  typedef struct packed {
    logic       zero;
    logic [1:0] rot;
  } code_t;

  // Queued vector instruction as it leaves execute
  typedef struct packed {
    logic [ITCM_AW-1:0] pc;
    vclass_e            vclass;
    logic [6:0]         func;
    logic [4:0]         mods;
    logic [VLEN_W-1:0]  len;
    logic [XLEN-1:0]    data;
    logic [XLEN-1:0]    operand;
  } vinstr_t;

endpackage
