// ============================================================================
// mbp_dma.sv  Descriptor DMA between system memory and banks
// ============================================================================

module mbp_dma
  import mbp_pkg::*;
  import mbp_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register page, bank port and ownership
    mbp_regbus_if.slave reg_bus,
    mbp_bank_if.port    bank_port,
    mbp_own_if.user     own,

    // AXI4 master, write address
    output logic [AXI_IDW-1:0] m_axi_awid_o,
    output logic [ AXI_AW-1:0] m_axi_awaddr_o,
    output logic [        7:0] m_axi_awlen_o,
    output logic [        2:0] m_axi_awsize_o,
    output logic [        1:0] m_axi_awburst_o,
    output logic [        3:0] m_axi_awcache_o,
    output logic [        2:0] m_axi_awprot_o,
    output logic               m_axi_awvalid_o,
    input  logic               m_axi_awready_i,

    // Write data
    output logic [  AXI_DW-1:0] m_axi_wdata_o,
    output logic [AXI_DW/8-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,

    // Write response
    input  logic [AXI_IDW-1:0] m_axi_bid_i,
    input  logic [        1:0] m_axi_bresp_i,
    input  logic               m_axi_bvalid_i,
    output logic               m_axi_bready_o,

    // Read address
    output logic [AXI_IDW-1:0] m_axi_arid_o,
    output logic [ AXI_AW-1:0] m_axi_araddr_o,
    output logic [        7:0] m_axi_arlen_o,
    output logic [        2:0] m_axi_arsize_o,
    output logic [        1:0] m_axi_arburst_o,
    output logic [        3:0] m_axi_arcache_o,
    output logic [        2:0] m_axi_arprot_o,
    output logic               m_axi_arvalid_o,
    input  logic               m_axi_arready_i,

    // Read data
    input  logic [AXI_IDW-1:0] m_axi_rid_i,
    input  logic [ AXI_DW-1:0] m_axi_rdata_i,
    input  logic [        1:0] m_axi_rresp_i,
    input  logic               m_axi_rlast_i,
    input  logic               m_axi_rvalid_i,
    output logic               m_axi_rready_o,

    // Status and interrupt pulses
    output logic busy_o,
    output logic irq_done_o,
    output logic irq_error_o
);

  // ==========================================================================
  // Signals
  // ==========================================================================

  // Control
  dma_state_e                                 state_q;
  logic                                       run;
  logic                                       clear;
  logic                                       start_request;
  logic                                       abort_request;
  logic                                       start;
  logic                                       abort;
  logic       [       AXI_AW-1:4]             head;
  logic                                       quiet;
  logic                                       list_pending_q;

  // Status
  logic                                       done_q;
  logic                                       error_q;
  dma_cause_e                                 cause_q;
  logic       [       AXI_AW-1:0]             err_desc_q;
  logic       [         XLEN-1:0]             done_count_q;
  logic                                       irq_done_q;
  logic                                       irq_error_q;

  // Faults
  logic                                       fault;
  dma_cause_e                                 fault_cause;
  logic       [       AXI_AW-1:0]             fault_addr;

  // Descriptor fetch
  logic                                       fetch_req;
  logic       [       AXI_AW-1:0]             fetch_addr;
  logic                                       fetch_take;
  logic                                       fetch_waiting;
  logic                                       desc_beat_valid;
  logic       [       AXI_DW-1:0]             desc_beat_data;
  logic       [              1:0]             desc_beat_resp;
  logic                                       desc_valid;
  dma_desc_t                                  desc;
  logic                                       desc_pop;

  // Planner
  dma_burst_t                                 burst;
  logic                                       credit_free;
  logic                                       load_ready;
  logic                                       load_push;
  logic                                       load_idle;
  logic                                       load_issue;
  logic                                       save_ready;
  logic       [DMA_ROW_COUNT_W:0]             save_rows_free;
  logic                                       save_push;
  logic                                       save_idle;
  logic                                       save_issue;
  logic                                       complete;
  logic                                       desc_done;
  logic                                       irq_done;
  logic                                       list_done;
  logic                                       plan_fault;
  dma_cause_e                                 plan_fault_cause;
  logic       [       AXI_AW-1:0]             plan_fault_addr;
  logic       [    DMA_SLOTS-1:0][AXI_AW-1:0] slot_addr;
  logic       [       AXI_AW-1:0]             oldest_addr;
  logic       [       AXI_AW-1:0]             cur_desc;

  // Read side
  logic                                       load_valid;
  dma_step_t                                  load_step;
  logic       [       AXI_DW-1:0]             load_row;
  logic                                       read_fault;
  dma_cause_e                                 read_fault_cause;
  logic       [   DMA_SLOT_W-1:0]             read_fault_slot;
  logic                                       retire_read;
  logic                                       read_idle;

  // Write side
  logic                                       save_valid;
  dma_step_t                                  save_step;
  logic                                       save_step_ready;
  logic                                       row_valid;
  logic       [       AXI_DW-1:0]             row;
  logic                                       write_fault;
  dma_cause_e                                 write_fault_cause;
  logic       [   DMA_SLOT_W-1:0]             write_fault_slot;
  logic                                       write_complete;
  logic                                       retire_write;
  logic                                       write_idle;

  // Bank port
  logic                                       bank_fault;
  logic       [   DMA_SLOT_W-1:0]             bank_fault_slot;
  logic                                       bank_complete;
  logic                                       bank_idle;

  // ==========================================================================
  // Registers
  // ==========================================================================
  mbp_dma_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_bus     (reg_bus),
      .start_o     (start_request),
      .abort_o     (abort_request),
      .head_o      (head),
      .busy_i      (busy_o),
      .done_i      (done_q),
      .error_i     (error_q),
      .cause_i     (cause_q),
      .cur_desc_i  (cur_desc),
      .err_desc_i  (err_desc_q),
      .done_count_i(done_count_q)
  );

  // ==========================================================================
  // Engine state
  // ==========================================================================
  assign run   = (state_q == DMA_RUN);
  assign clear = (state_q == DMA_IDLE);
  assign start = start_request && state_q == DMA_IDLE;
  assign abort = abort_request && state_q == DMA_RUN;
  assign quiet = read_idle && write_idle && bank_idle;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q        <= DMA_IDLE;
      list_pending_q <= 1'b0;
    end else begin
      unique case (state_q)
        DMA_IDLE: begin
          list_pending_q <= 1'b0;
          if (start) begin
            state_q <= DMA_RUN;
          end
        end
        DMA_RUN: begin
          if (fault || abort) begin
            state_q <= DMA_DRAIN;
          end else if (list_done) begin
            list_pending_q <= 1'b1;
          end else if (list_pending_q && quiet) begin
            state_q <= DMA_IDLE;
          end
        end
        DMA_DRAIN: begin
          if (quiet) begin
            state_q <= DMA_IDLE;
          end
        end
        default: state_q <= DMA_IDLE;
      endcase
    end
  end

  assign busy_o = (state_q != DMA_IDLE);

  // ==========================================================================
  // Faults
  // ==========================================================================

  // Several faults can land in one cycle. The bank port is checked first,
  // then read data, write responses and the planner.
  always_comb begin
    fault = 1'b0;
    fault_cause = DMA_CAUSE_NONE;
    fault_addr = '0;
    if (bank_fault) begin
      fault = 1'b1;
      fault_cause = DMA_CAUSE_BANK;
      fault_addr = slot_addr[bank_fault_slot];
    end else if (read_fault) begin
      fault = 1'b1;
      fault_cause = read_fault_cause;
      fault_addr = slot_addr[read_fault_slot];
    end else if (write_fault) begin
      fault = 1'b1;
      fault_cause = write_fault_cause;
      fault_addr = slot_addr[write_fault_slot];
    end else if (plan_fault) begin
      fault = 1'b1;
      fault_cause = plan_fault_cause;
      fault_addr = plan_fault_addr;
    end
    fault = fault && run;
  end

  // A fault in the cycle of a completion concerns a later descriptor, so the
  // completion stands
  assign complete = bank_complete || write_complete;

  // ==========================================================================
  // Status
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      error_q      <= 1'b0;
      cause_q      <= DMA_CAUSE_NONE;
      err_desc_q   <= '0;
      done_count_q <= '0;
      irq_done_q   <= 1'b0;
      irq_error_q  <= 1'b0;
    end else begin
      irq_done_q  <= irq_done && !write_complete;
      irq_error_q <= 1'b0;

      if (start) begin
        done_q       <= 1'b0;
        error_q      <= 1'b0;
        cause_q      <= DMA_CAUSE_NONE;
        done_count_q <= '0;
      end else if (desc_done) begin
        done_count_q <= done_count_q + 1'b1;
      end

      if (fault) begin
        cause_q    <= fault_cause;
        err_desc_q <= fault_addr;
      end else if (abort) begin
        cause_q    <= DMA_CAUSE_ABORT;
        err_desc_q <= oldest_addr;
      end

      if (state_q == DMA_DRAIN && quiet) begin
        error_q     <= 1'b1;
        irq_error_q <= 1'b1;
      end
      if (state_q == DMA_RUN && list_pending_q && quiet && !fault && !abort) begin
        done_q <= 1'b1;
      end
    end
  end

  // A SAVE completes at its last B response, which the write path reports a
  // cycle later, so its pulse leaves at once. A LOAD's pulse is registered.
  assign irq_done_o  = irq_done_q || (irq_done && write_complete);
  assign irq_error_o = irq_error_q;

  // ==========================================================================
  // Units
  // ==========================================================================
  mbp_dma_fetch u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .start_i      (start),
      .head_i       (head),
      .run_i        (run),
      .waiting_i    (fetch_waiting),
      .fetch_req_o  (fetch_req),
      .fetch_addr_o (fetch_addr),
      .fetch_grant_i(fetch_take),
      .beat_valid_i (desc_beat_valid),
      .beat_data_i  (desc_beat_data),
      .beat_resp_i  (desc_beat_resp),
      .desc_valid_o (desc_valid),
      .desc_o       (desc),
      .desc_pop_i   (desc_pop)
  );

  mbp_dma_plan u_plan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .run_i           (run),
      .desc_valid_i    (desc_valid),
      .desc_i          (desc),
      .desc_pop_o      (desc_pop),
      .owner_i         (own.owner),
      .load_idle_i     (load_idle),
      .save_idle_i     (save_idle),
      .issue_i         (load_issue || save_issue),
      .waiting_o       (fetch_waiting),
      .fetch_req_i     (fetch_req),
      .fetch_take_i    (fetch_take),
      .retire_read_i   (retire_read),
      .retire_write_i  (retire_write),
      .credit_free_o   (credit_free),
      .burst_o         (burst),
      .load_ready_i    (load_ready),
      .load_push_o     (load_push),
      .save_ready_i    (save_ready),
      .save_rows_free_i(save_rows_free),
      .save_push_o     (save_push),
      .complete_i      (complete),
      .desc_done_o     (desc_done),
      .irq_done_o      (irq_done),
      .list_done_o     (list_done),
      .fault_o         (plan_fault),
      .fault_cause_o   (plan_fault_cause),
      .fault_addr_o    (plan_fault_addr),
      .slot_addr_o     (slot_addr),
      .fetch_addr_i    (fetch_addr),
      .oldest_addr_o   (oldest_addr),
      .cur_desc_o      (cur_desc)
  );

  mbp_dma_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .run_i          (run),
      .fetch_req_i    (fetch_req),
      .fetch_addr_i   (fetch_addr),
      .fetch_take_o   (fetch_take),
      .credit_free_i  (credit_free),
      .burst_i        (burst),
      .push_i         (load_push),
      .ready_o        (load_ready),
      .idle_address_o (load_idle),
      .issue_o        (load_issue),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .desc_valid_o   (desc_beat_valid),
      .desc_data_o    (desc_beat_data),
      .desc_resp_o    (desc_beat_resp),
      .step_valid_o   (load_valid),
      .step_o         (load_step),
      .step_wdata_o   (load_row),
      .fault_o        (read_fault),
      .fault_cause_o  (read_fault_cause),
      .fault_slot_o   (read_fault_slot),
      .retire_o       (retire_read),
      .idle_o         (read_idle)
  );

  mbp_dma_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .run_i          (run),
      .burst_i        (burst),
      .push_i         (save_push),
      .ready_o        (save_ready),
      .rows_free_o    (save_rows_free),
      .idle_address_o (save_idle),
      .issue_o        (save_issue),
      .step_valid_o   (save_valid),
      .step_o         (save_step),
      .step_ready_i   (save_step_ready),
      .row_valid_i    (row_valid),
      .row_i          (row),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .fault_o        (write_fault),
      .fault_cause_o  (write_fault_cause),
      .fault_slot_o   (write_fault_slot),
      .complete_o     (write_complete),
      .retire_o       (retire_write),
      .idle_o         (write_idle)
  );

  mbp_dma_bank u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .run_i       (run),
      .load_valid_i(load_valid),
      .load_step_i (load_step),
      .load_row_i  (load_row),
      .save_valid_i(save_valid),
      .save_step_i (save_step),
      .save_ready_o(save_step_ready),
      .bank_port   (bank_port),
      .fault_o     (bank_fault),
      .fault_slot_o(bank_fault_slot),
      .complete_o  (bank_complete),
      .row_valid_o (row_valid),
      .row_o       (row),
      .idle_o      (bank_idle)
  );

endmodule
