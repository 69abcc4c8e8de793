// ============================================================================
// mbp_dma_wr.sv  Save rows, row buffer and write channels
// ============================================================================

module mbp_dma_wr
  import mbp_pkg::*;
  import mbp_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic clear_i,
    input logic run_i,

    // Save bursts from the planner
    input  dma_burst_t                     burst_i,
    input  logic                           push_i,
    output logic                           ready_o,
    output logic       [DMA_ROW_COUNT_W:0] rows_free_o,
    output logic                           idle_address_o,
    output logic                           issue_o,

    // Bank read steps and their data
    output logic                   step_valid_o,
    output dma_step_t              step_o,
    input  logic                   step_ready_i,
    input  logic                   row_valid_i,
    input  logic      [AXI_DW-1:0] row_i,

    // AXI4 write address
    output logic [AXI_IDW-1:0] m_axi_awid_o,
    output logic [ AXI_AW-1:0] m_axi_awaddr_o,
    output logic [        7:0] m_axi_awlen_o,
    output logic [        2:0] m_axi_awsize_o,
    output logic [        1:0] m_axi_awburst_o,
    output logic [        3:0] m_axi_awcache_o,
    output logic [        2:0] m_axi_awprot_o,
    output logic               m_axi_awvalid_o,
    input  logic               m_axi_awready_i,

    // AXI4 write data
    output logic [  AXI_DW-1:0] m_axi_wdata_o,
    output logic [AXI_DW/8-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,

    // AXI4 write response
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_IDW-1:0] m_axi_bid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [        1:0] m_axi_bresp_i,
    input  logic               m_axi_bvalid_i,
    output logic               m_axi_bready_o,

    // Status
    output logic                        fault_o,
    output dma_cause_e                  fault_cause_o,
    output logic       [DMA_SLOT_W-1:0] fault_slot_o,
    output logic                        complete_o,
    output logic                        retire_o,
    output logic                        idle_o
);

  localparam int unsigned COUNT_W = $clog2(DMA_MAX_OUTSTANDING + 1);
  localparam int unsigned ROWS_W = DMA_ROW_COUNT_W + 1;

  // Each queue uses only part of the burst record
  /* verilator lint_off UNUSEDSIGNAL */
  dma_burst_t                       step_burst;
  dma_burst_t                       aw_burst;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read steps
  logic                             step_empty;
  logic                             step_full;
  logic           [DMA_BEATS_W-2:0] step_beat_q;
  logic                             step_taken;
  logic                             step_done;

  // Row buffer
  logic           [     ROWS_W-1:0] reserved_q;
  logic                             row_empty;
  logic           [     AXI_DW-1:0] row_head;
  logic                             row_pop;

  // Write address
  logic                             aw_empty;
  logic                             aw_full;
  logic                             aw_load;
  logic                             aw_valid_q;
  logic                             aw_open_q;
  logic           [     AXI_AW-1:0] aw_addr_q;
  logic           [DMA_BEATS_W-2:0] aw_len_q;
  dma_write_tag_t                   aw_tag_q;
  logic                             aw_handshake;
  logic           [    COUNT_W-1:0] outstanding_q;

  // Write data
  logic           [DMA_BEATS_W-2:0] w_len;
  logic                             w_len_empty;
  logic           [DMA_BEATS_W-2:0] w_beat_q;
  logic                             w_load;
  logic                             w_last;
  logic                             w_valid_q;
  logic           [     AXI_DW-1:0] w_data_q;
  logic           [   AXI_DW/8-1:0] w_strb_q;
  logic                             w_last_q;

  // Write response
  logic                             bready_q;
  logic                             b_valid_q;
  logic           [            1:0] b_resp_q;
  dma_write_tag_t                   b_tag;
  logic                             b_tag_empty;

  assign ready_o = !step_full && !aw_full;
  assign idle_address_o = aw_empty && !aw_valid_q;

  // ==========================================================================
  // Bank read steps
  // ==========================================================================
  mbp_dma_fifo #(
      .WIDTH($bits(dma_burst_t)),
      .DEPTH(DMA_PLAN_QUEUE)
  ) u_steps (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push_i),
      .data_i (burst_i),
      .pop_i  (step_done),
      .data_o (step_burst),
      .empty_o(step_empty),
      .full_o (step_full)
  );

  assign step_valid_o = run_i && !step_empty;
  assign step_taken = step_valid_o && step_ready_i;
  assign step_done = step_taken && step_beat_q == step_burst.len;

  always_comb begin
    step_o.write  = 1'b0;
    step_o.open   = step_burst.open && step_beat_q == '0;
    step_o.bank   = step_burst.bank;
    step_o.offset = step_burst.offset;
    step_o.last   = step_burst.last && step_beat_q == step_burst.len;
    step_o.slot   = step_burst.slot;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      step_beat_q <= '0;
    end else if (step_taken) begin
      step_beat_q <= step_done ? '0 : step_beat_q + 1'b1;
    end
  end

  // ==========================================================================
  // Row buffer
  // ==========================================================================

  // Space is reserved when a burst is planned, so a returning row always fits
  /* verilator lint_off PINCONNECTEMPTY */
  mbp_dma_fifo #(
      .WIDTH(AXI_DW),
      .DEPTH(DMA_ROW_BUFFER)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (row_valid_i && run_i),
      .data_i (row_i),
      .pop_i  (row_pop),
      .data_o (row_head),
      .empty_o(row_empty),
      .full_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (push_i ? ROWS_W'(burst_i.len) + 1'b1 : '0) - ROWS_W'(row_pop);
    end
  end

  assign rows_free_o = ROWS_W'(DMA_ROW_BUFFER) - reserved_q;

  // ==========================================================================
  // Write address
  // ==========================================================================
  mbp_dma_fifo #(
      .WIDTH($bits(dma_burst_t)),
      .DEPTH(DMA_PLAN_QUEUE)
  ) u_aw_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push_i),
      .data_i (burst_i),
      .pop_i  (aw_load),
      .data_o (aw_burst),
      .empty_o(aw_empty),
      .full_o (aw_full)
  );

  assign aw_load = run_i && (!aw_valid_q || m_axi_awready_i) && !aw_empty;
  assign aw_handshake = aw_valid_q && m_axi_awready_i;
  assign issue_o = aw_handshake && aw_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_open_q     <= aw_burst.open;
      aw_addr_q     <= aw_burst.addr;
      aw_len_q      <= aw_burst.len;
      aw_tag_q.last <= aw_burst.last;
      aw_tag_q.slot <= aw_burst.slot;
    end
  end

  assign m_axi_awid_o    = DMA_AXI_ID;
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = 8'(aw_len_q);
  assign m_axi_awsize_o  = DMA_AXI_SIZE;
  assign m_axi_awburst_o = DMA_AXI_BURST_INCR;
  assign m_axi_awcache_o = DMA_AXI_CACHE;
  assign m_axi_awprot_o  = DMA_AXI_PROT;
  assign m_axi_awvalid_o = aw_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (aw_handshake && !retire_o) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!aw_handshake && retire_o) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // ==========================================================================
  // Write data
  // ==========================================================================

  // Beats follow their burst's address. After a stop every beat still owed
  // goes out with its strobes low, so the slave can close the burst.
  /* verilator lint_off PINCONNECTEMPTY */
  mbp_dma_fifo #(
      .WIDTH(DMA_BEATS_W - 1),
      .DEPTH(DMA_MAX_OUTSTANDING)
  ) u_w_lengths (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (aw_handshake),
      .data_i (aw_len_q),
      .pop_i  (w_load && w_last),
      .data_o (w_len),
      .empty_o(w_len_empty),
      .full_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign w_load  = (!w_valid_q || m_axi_wready_i) && !w_len_empty && (!run_i || !row_empty);
  assign w_last  = (w_beat_q == w_len);
  assign row_pop = w_load && run_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_beat_q  <= w_last ? '0 : w_beat_q + 1'b1;
      end else if (m_axi_wready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= run_i ? row_head : '0;
      w_strb_q <= run_i ? '1 : '0;
      w_last_q <= w_last;
    end
  end

  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;
  assign m_axi_wvalid_o = w_valid_q;

  // ==========================================================================
  // Write response
  // ==========================================================================
  // Depth covers every burst in flight, so no full flag is needed
  /* verilator lint_off PINCONNECTEMPTY */
  mbp_dma_fifo #(
      .WIDTH($bits(dma_write_tag_t)),
      .DEPTH(DMA_MAX_OUTSTANDING)
  ) u_b_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (aw_handshake),
      .data_i (aw_tag_q),
      .pop_i  (retire_o),
      .data_o (b_tag),
      .empty_o(b_tag_empty),
      .full_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && bready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i && bready_q) begin
      b_resp_q <= m_axi_bresp_i;
    end
  end

  assign m_axi_bready_o = bready_q;

  assign retire_o = b_valid_q && !b_tag_empty;
  assign fault_o = retire_o && b_resp_q[1];
  assign fault_cause_o = (b_resp_q == DMA_RESP_DECERR) ? DMA_CAUSE_DECERR : DMA_CAUSE_SLVERR;
  assign fault_slot_o = b_tag.slot;
  assign complete_o = retire_o && !b_resp_q[1] && b_tag.last;

  assign idle_o = !aw_valid_q && outstanding_q == '0 && w_len_empty && !w_valid_q && !b_valid_q;

endmodule
