// ============================================================================
// mbp_dma_rd.sv  Read channels, descriptor beats and load rows
// ============================================================================

module mbp_dma_rd
  import mbp_pkg::*;
  import mbp_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic clear_i,
    input logic run_i,

    // Descriptor fetch
    input  logic              fetch_req_i,
    input  logic [AXI_AW-1:0] fetch_addr_i,
    output logic              fetch_take_o,
    input  logic              credit_free_i,

    // Load bursts from the planner
    input  dma_burst_t burst_i,
    input  logic       push_i,
    output logic       ready_o,
    output logic       idle_address_o,
    output logic       issue_o,

    // AXI4 read address
    output logic [AXI_IDW-1:0] m_axi_arid_o,
    output logic [ AXI_AW-1:0] m_axi_araddr_o,
    output logic [        7:0] m_axi_arlen_o,
    output logic [        2:0] m_axi_arsize_o,
    output logic [        1:0] m_axi_arburst_o,
    output logic [        3:0] m_axi_arcache_o,
    output logic [        2:0] m_axi_arprot_o,
    output logic               m_axi_arvalid_o,
    input  logic               m_axi_arready_i,

    // AXI4 read data
    // The ID is fixed, so data comes back in order and rid is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_IDW-1:0] m_axi_rid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ AXI_DW-1:0] m_axi_rdata_i,
    input  logic [        1:0] m_axi_rresp_i,
    input  logic               m_axi_rlast_i,
    input  logic               m_axi_rvalid_i,
    output logic               m_axi_rready_o,

    // Descriptor beats
    output logic              desc_valid_o,
    output logic [AXI_DW-1:0] desc_data_o,
    output logic [       1:0] desc_resp_o,

    // Load rows for the bank port
    output logic                   step_valid_o,
    output dma_step_t              step_o,
    output logic      [AXI_DW-1:0] step_wdata_o,

    // Status
    output logic                        fault_o,
    output dma_cause_e                  fault_cause_o,
    output logic       [DMA_SLOT_W-1:0] fault_slot_o,
    output logic                        retire_o,
    output logic                        idle_o
);

  localparam int unsigned TAG_COUNT_W = $clog2(DMA_MAX_OUTSTANDING + 1);

  logic                            queue_empty;
  logic                            queue_full;
  dma_burst_t                      queued;
  logic                            ar_free;
  logic                            ar_load_data;
  logic                            ar_valid_q;
  logic          [     AXI_AW-1:0] ar_addr_q;
  logic          [            7:0] ar_len_q;
  dma_read_tag_t                   ar_tag_q;
  logic                            ar_handshake;
  dma_read_tag_t                   tag;
  logic                            tag_empty;
  logic          [TAG_COUNT_W-1:0] outstanding_q;

  logic                            rready_q;
  logic                            r_valid_q;
  logic          [     AXI_DW-1:0] r_data_q;
  logic          [            1:0] r_resp_q;
  logic                            r_last_q;
  logic          [DMA_BEATS_W-2:0] beat_q;
  logic                            r_error;
  logic                            step_valid_q;
  dma_step_t                       step_q;
  logic          [     AXI_DW-1:0] step_wdata_q;

  // ==========================================================================
  // Load burst queue
  // ==========================================================================
  mbp_dma_fifo #(
      .WIDTH($bits(dma_burst_t)),
      .DEPTH(DMA_PLAN_QUEUE)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push_i),
      .data_i (burst_i),
      .pop_i  (ar_load_data),
      .data_o (queued),
      .empty_o(queue_empty),
      .full_o (queue_full)
  );

  assign ready_o = !queue_full;
  assign idle_address_o = queue_empty && !ar_valid_q;

  // ==========================================================================
  // Read address
  // ==========================================================================

  // Descriptor fetches go first, because a short list waits on them. The
  // first burst of a descriptor goes ahead of a fetch, so that its request
  // follows its planning by a fixed 2 cycles.
  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign fetch_take_o = run_i && ar_free && fetch_req_i && credit_free_i
      && (queue_empty || !queued.open);
  assign ar_load_data = run_i && ar_free && !fetch_take_o && !queue_empty;
  assign ar_handshake = ar_valid_q && m_axi_arready_i;
  assign issue_o = ar_handshake && !ar_tag_q.is_desc && ar_tag_q.burst.open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (fetch_take_o || ar_load_data) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_take_o) begin
      ar_addr_q        <= fetch_addr_i;
      ar_len_q         <= '0;
      ar_tag_q.is_desc <= 1'b1;
      ar_tag_q.burst   <= '0;
    end else if (ar_load_data) begin
      ar_addr_q        <= queued.addr;
      ar_len_q         <= 8'(queued.len);
      ar_tag_q.is_desc <= 1'b0;
      ar_tag_q.burst   <= queued;
    end
  end

  assign m_axi_arid_o    = DMA_AXI_ID;
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = ar_len_q;
  assign m_axi_arsize_o  = DMA_AXI_SIZE;
  assign m_axi_arburst_o = DMA_AXI_BURST_INCR;
  assign m_axi_arcache_o = DMA_AXI_CACHE;
  assign m_axi_arprot_o  = DMA_AXI_PROT;
  assign m_axi_arvalid_o = ar_valid_q;

  // ==========================================================================
  // Bursts in flight
  // ==========================================================================
  // Depth covers every burst in flight, so no full flag is needed
  /* verilator lint_off PINCONNECTEMPTY */
  mbp_dma_fifo #(
      .WIDTH($bits(dma_read_tag_t)),
      .DEPTH(DMA_MAX_OUTSTANDING)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (ar_handshake),
      .data_i (ar_tag_q),
      .pop_i  (retire_o),
      .data_o (tag),
      .empty_o(tag_empty),
      .full_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (ar_handshake && !retire_o) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!ar_handshake && retire_o) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  // Read data is never held back, because the bank port takes a row in every
  // cycle. Beats after a stop are taken and dropped.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= m_axi_rvalid_i && rready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && rready_q) begin
      r_data_q <= m_axi_rdata_i;
      r_resp_q <= m_axi_rresp_i;
      r_last_q <= m_axi_rlast_i;
    end
  end

  assign m_axi_rready_o = rready_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      beat_q <= '0;
    end else if (r_valid_q) begin
      beat_q <= r_last_q ? '0 : beat_q + 1'b1;
    end
  end

  assign retire_o = r_valid_q && r_last_q && !tag_empty;
  assign r_error = r_resp_q[1];

  assign desc_valid_o = r_valid_q && tag.is_desc;
  assign desc_data_o = r_data_q;
  assign desc_resp_o = r_resp_q;

  assign fault_o = r_valid_q && !tag.is_desc && r_error;
  assign fault_cause_o = (r_resp_q == DMA_RESP_DECERR) ? DMA_CAUSE_DECERR : DMA_CAUSE_SLVERR;
  assign fault_slot_o = tag.burst.slot;

  // ==========================================================================
  // Load rows
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= run_i && r_valid_q && !tag.is_desc && !r_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      step_q.write  <= 1'b1;
      step_q.open   <= tag.burst.open && beat_q == '0;
      step_q.bank   <= tag.burst.bank;
      step_q.offset <= tag.burst.offset;
      step_q.last   <= tag.burst.last && r_last_q;
      step_q.slot   <= tag.burst.slot;
      step_wdata_q  <= r_data_q;
    end
  end

  assign step_valid_o = step_valid_q;
  assign step_o = step_q;
  assign step_wdata_o = step_wdata_q;

  assign idle_o = !ar_valid_q && outstanding_q == '0 && !r_valid_q && !step_valid_q;

endmodule
