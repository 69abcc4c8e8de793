// ============================================================================
// mbp_dma_fetch.sv  Descriptor fetch, check and prefetch queue
// ============================================================================

module mbp_dma_fetch
  import mbp_pkg::*;
  import mbp_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic                             clear_i,
    input logic                             start_i,
    input logic [AXI_AW-1:DMA_ROW_ADDR_LSB] head_i,
    input logic                             run_i,

    // Read address request
    input  logic              waiting_i,
    output logic              fetch_req_o,
    output logic [AXI_AW-1:0] fetch_addr_o,
    input  logic              fetch_grant_i,

    // Descriptor beat from the R channel. Bits 3:0 of the next pointer are
    // ignored.
    input logic              beat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_DW-1:0] beat_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [       1:0] beat_resp_i,

    // Descriptors in list order
    output logic      desc_valid_o,
    output dma_desc_t desc_o,
    input  logic      desc_pop_i
);

  logic      [    AXI_AW-1:4] pointer_q;
  logic                       busy_q;
  logic                       ended_q;
  logic      [    AXI_AW-1:4] next_pointer;
  logic      [      XLEN-1:0] word_addr;
  // Bits 31:27 and 15 of the placement word are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      XLEN-1:0] word_place;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      XLEN-1:0] word_flags;
  dma_desc_t                  fetched;
  logic      [DMA_ROWS_W-1:0] end_row;
  logic                       queue_empty;
  logic                       queue_full;

  // ==========================================================================
  // Fetch pointer
  // ==========================================================================

  // One fetch at a time, because the next address comes with the beat. At
  // most 2 fetched descriptors wait for their first address handshake.
  assign fetch_req_o  = run_i && !busy_q && !ended_q && !queue_full && (queue_empty || !waiting_i);
  assign fetch_addr_o = {pointer_q, 4'd0};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      busy_q    <= 1'b0;
      ended_q   <= 1'b0;
    end else if (start_i) begin
      pointer_q <= head_i;
      busy_q    <= 1'b0;
      ended_q   <= 1'b0;
    end else if (clear_i) begin
      busy_q  <= 1'b0;
      ended_q <= 1'b0;
    end else begin
      if (fetch_grant_i) begin
        busy_q <= 1'b1;
      end
      if (beat_valid_i) begin
        busy_q    <= 1'b0;
        pointer_q <= next_pointer;
        if (fetched.last || fetched.cause != DMA_CAUSE_NONE) begin
          ended_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Decode and check
  // ==========================================================================
  assign next_pointer = beat_data_i[AXI_AW-1:4];
  assign word_addr = beat_data_i[1*XLEN+:XLEN];
  assign word_place = beat_data_i[2*XLEN+:XLEN];
  assign word_flags = beat_data_i[3*XLEN+:XLEN];

  assign end_row = DMA_ROWS_W'(word_place[DESC_W2_OFFSET_LSB+2+:OFFSET_W-2])
      + word_place[DESC_W2_ROWS_LSB+:DMA_ROWS_W];

  always_comb begin
    fetched.addr     = {pointer_q, 4'd0};
    fetched.sys_addr = word_addr;
    fetched.offset   = word_place[DESC_W2_OFFSET_LSB+:OFFSET_W];
    fetched.bank     = word_place[DESC_W2_BANK_LSB+:BANK_W];
    fetched.rows     = word_place[DESC_W2_ROWS_LSB+:DMA_ROWS_W];
    fetched.dir      = dma_dir_e'(word_flags[DESC_W3_DIR]);
    fetched.irq      = word_flags[DESC_W3_IRQ];
    fetched.last     = word_flags[DESC_W3_LAST];
    fetched.cause    = DMA_CAUSE_NONE;

    if (beat_resp_i == DMA_RESP_SLVERR) begin
      fetched.cause = DMA_CAUSE_SLVERR;
    end else if (beat_resp_i == DMA_RESP_DECERR) begin
      fetched.cause = DMA_CAUSE_DECERR;
    end else if (fetched.rows == '0 || end_row > DMA_ROWS_W'(DMA_BANK_ROWS)
                 || word_addr[DMA_ROW_ADDR_LSB-1:0] != '0 || fetched.offset[1:0] != '0) begin
      fetched.cause = DMA_CAUSE_DESC;
    end
  end

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================
  mbp_dma_fifo #(
      .WIDTH($bits(dma_desc_t)),
      .DEPTH(DMA_DESC_QUEUE)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (beat_valid_i && run_i),
      .data_i (fetched),
      .pop_i  (desc_pop_i),
      .data_o (desc_o),
      .empty_o(queue_empty),
      .full_o (queue_full)
  );

  assign desc_valid_o = !queue_empty;

endmodule
