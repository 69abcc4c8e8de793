// ============================================================================
// mbp_dma_pkg.sv  Descriptor DMA constants and records
// ============================================================================

package mbp_dma_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned DMA_BEATS_W = 5;
  localparam int unsigned DMA_SLOTS = 8;
  localparam int unsigned DMA_SLOT_W = 3;
  localparam int unsigned DMA_CREDIT_W = 4;
  localparam int unsigned DMA_DESC_QUEUE = 2;
  localparam int unsigned DMA_PLAN_QUEUE = 2;
  localparam int unsigned DMA_ROW_BUFFER = 32;
  localparam int unsigned DMA_ROW_COUNT_W = 6;
  localparam int unsigned DMA_BANK_ROWS = BANK_SAMPLES / SUBBLOCKS;
  localparam int unsigned DMA_ROW_ADDR_LSB = 4;
  localparam int unsigned DMA_PAGE_ROWS = 256;
  localparam int unsigned DMA_PAGE_ROWS_W = 9;

  // ==========================================================================
  // Fixed AXI fields
  // ==========================================================================
  localparam logic [AXI_IDW-1:0] DMA_AXI_ID = '0;
  localparam logic [2:0] DMA_AXI_SIZE = 3'd4;
  localparam logic [1:0] DMA_AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] DMA_AXI_CACHE = 4'b0011;
  localparam logic [2:0] DMA_AXI_PROT = 3'b000;
  localparam logic [1:0] DMA_RESP_SLVERR = 2'b10;
  localparam logic [1:0] DMA_RESP_DECERR = 2'b11;

  // A bank step of one row
  localparam logic [2:0] DMA_STEP_COUNT = 3'd4;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Descriptor as fetched. A cause other than NONE marks a descriptor that
  // stops the list when it reaches the planner.
  typedef struct packed {
    logic [AXI_AW-1:0]     addr;
    logic [AXI_AW-1:0]     sys_addr;
    logic [OFFSET_W-1:0]   offset;
    logic [BANK_W-1:0]     bank;
    logic [DMA_ROWS_W-1:0] rows;
    dma_dir_e              dir;
    logic                  irq;
    logic                  last;
    dma_cause_e            cause;
  } dma_desc_t;

  // One planned burst
  typedef struct packed {
    logic [AXI_AW-1:0]      addr;
    logic [DMA_BEATS_W-2:0] len;
    logic [BANK_W-1:0]      bank;
    logic [OFFSET_W-1:0]    offset;
    logic                   open;
    logic                   last;
    logic [DMA_SLOT_W-1:0]  slot;
  } dma_burst_t;

  // Routing of one read burst on the R channel
  typedef struct packed {
    logic       is_desc;
    dma_burst_t burst;
  } dma_read_tag_t;

  // Write response bookkeeping
  typedef struct packed {
    logic                  last;
    logic [DMA_SLOT_W-1:0] slot;
  } dma_write_tag_t;

  // One row step on the bank port
  typedef struct packed {
    logic                  write;
    logic                  open;
    logic [BANK_W-1:0]     bank;
    logic [OFFSET_W-1:0]   offset;
    logic                  last;
    logic [DMA_SLOT_W-1:0] slot;
  } dma_step_t;

  typedef enum logic [1:0] {
    DMA_IDLE  = 2'd0,
    DMA_RUN   = 2'd1,
    DMA_DRAIN = 2'd2
  } dma_state_e;

endpackage
