// ============================================================================
// mbp_top.sv  Marbach-BBP top level with flat ports
// ============================================================================

module mbp_top
  import mbp_pkg::*;
#(
    parameter bit HAS_DFE = 1'b1,
    parameter bit HAS_CGEN = 1'b1,
    parameter bit HAS_BUTTERFLY = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Host AXI4-Lite slave
    input  logic [HOST_AW-1:0] s_axil_awaddr_i,
    input  logic               s_axil_awvalid_i,
    output logic               s_axil_awready_o,
    input  logic [   XLEN-1:0] s_axil_wdata_i,
    input  logic [        3:0] s_axil_wstrb_i,
    input  logic               s_axil_wvalid_i,
    output logic               s_axil_wready_o,
    output logic [        1:0] s_axil_bresp_o,
    output logic               s_axil_bvalid_o,
    input  logic               s_axil_bready_i,
    input  logic [HOST_AW-1:0] s_axil_araddr_i,
    input  logic               s_axil_arvalid_i,
    output logic               s_axil_arready_o,
    output logic [   XLEN-1:0] s_axil_rdata_o,
    output logic [        1:0] s_axil_rresp_o,
    output logic               s_axil_rvalid_o,
    input  logic               s_axil_rready_i,

    // DMA AXI4 master
    output logic [ AXI_IDW-1:0] m_axi_awid_o,
    output logic [  AXI_AW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AXI_DW-1:0] m_axi_wdata_o,
    output logic [AXI_DW/8-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [ AXI_IDW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [ AXI_IDW-1:0] m_axi_arid_o,
    output logic [  AXI_AW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [ AXI_IDW-1:0] m_axi_rid_i,
    input  logic [  AXI_DW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    // Antenna inputs
    input  logic [SAMPLE_W-1:0] s_axis_ant0_tdata_i,
    input  logic                s_axis_ant0_tvalid_i,
    output logic                s_axis_ant0_tready_o,
    input  logic [SAMPLE_W-1:0] s_axis_ant1_tdata_i,
    input  logic                s_axis_ant1_tvalid_i,
    output logic                s_axis_ant1_tready_o,
    input  logic [SAMPLE_W-1:0] s_axis_ant2_tdata_i,
    input  logic                s_axis_ant2_tvalid_i,
    output logic                s_axis_ant2_tready_o,
    input  logic [SAMPLE_W-1:0] s_axis_ant3_tdata_i,
    input  logic                s_axis_ant3_tvalid_i,
    output logic                s_axis_ant3_tready_o,

    output logic irq_o
);

  localparam int unsigned NUM_PAGES = 9;

  // ==========================================================================
  // Resets
  // ==========================================================================
  logic core_rst;
  logic core_rst_next;
  logic core_rst_n;

  assign core_rst_n = rst_ni && !core_rst;

  // ==========================================================================
  // Register bus
  // ==========================================================================
  mbp_regbus_if ctl_bus ();
  mbp_regbus_if page_bus[NUM_PAGES] ();

  logic [NUM_PAGES-1:0]           page_present;
  logic [NUM_PAGES-1:0]           page_req;
  logic                           page_we;
  logic                           page_host;
  logic [   REG_AW-1:0]           page_addr;
  logic [     XLEN-1:0]           page_wdata;
  logic [NUM_PAGES-1:0]           page_err;
  logic [NUM_PAGES-1:0][XLEN-1:0] page_rdata;

  logic                           host_reg_req;
  logic                           host_reg_we;
  logic [   REG_AW-1:0]           host_reg_addr;
  logic [     XLEN-1:0]           host_reg_wdata;
  logic                           host_reg_gnt;
  logic                           host_reg_err;
  logic [     XLEN-1:0]           host_reg_rdata;

  // Pages of units that are not built read as zero
  always_comb begin
    page_present            = '0;
    page_present[PAGE_CGEN] = HAS_CGEN;
    page_present[PAGE_GLB]  = 1'b1;
    page_present[PAGE_EVT]  = 1'b1;
    page_present[PAGE_XBAR] = 1'b1;
    page_present[PAGE_DMA]  = 1'b1;
    page_present[PAGE_VALU] = 1'b1;
    page_present[PAGE_VMAC] = 1'b1;
    page_present[PAGE_DFE]  = HAS_DFE;
    page_present[PAGE_MBX]  = 1'b1;
  end

  mbp_regdec #(
      .NUM_PAGES(NUM_PAGES)
  ) u_regdec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_in_reset_i(core_rst),
      .page_present_i (page_present),
      .ctl_bus        (ctl_bus),
      .host_req_i     (host_reg_req),
      .host_we_i      (host_reg_we),
      .host_addr_i    (host_reg_addr),
      .host_wdata_i   (host_reg_wdata),
      .host_gnt_o     (host_reg_gnt),
      .host_err_o     (host_reg_err),
      .host_rdata_o   (host_reg_rdata),
      .page_req_o     (page_req),
      .page_we_o      (page_we),
      .page_host_o    (page_host),
      .page_addr_o    (page_addr),
      .page_wdata_o   (page_wdata),
      .page_err_i     (page_err),
      .page_rdata_i   (page_rdata)
  );

  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_page
    assign page_bus[p].req   = page_req[p];
    assign page_bus[p].we    = page_we;
    assign page_bus[p].host  = page_host;
    assign page_bus[p].addr  = page_addr;
    assign page_bus[p].wdata = page_wdata;
    assign page_err[p]       = page_bus[p].err;
    assign page_rdata[p]     = page_bus[p].rdata;
  end

  // ==========================================================================
  // Global page
  // ==========================================================================
  logic alu_faulted;
  logic mac_faulted;
  logic dma_busy;

  mbp_glb #(
      .HAS_DFE      (HAS_DFE),
      .HAS_CGEN     (HAS_CGEN),
      .HAS_BUTTERFLY(HAS_BUTTERFLY)
  ) u_glb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bus            (page_bus[PAGE_GLB]),
      .alu_faulted_i  (alu_faulted),
      .mac_faulted_i  (mac_faulted),
      .dma_busy_i     (dma_busy),
      .core_rst_o     (core_rst),
      .core_rst_next_o(core_rst_next)
  );

  // ==========================================================================
  // Controller
  // ==========================================================================
  mbp_vq_if alu_vq ();
  mbp_vq_if mac_vq ();
  mbp_job_if job ();

  logic            host_tcm_req;
  logic            host_tcm_we;
  logic [    16:0] host_tcm_addr;
  logic [XLEN-1:0] host_tcm_wdata;
  logic [     3:0] host_tcm_wstrb;
  logic [XLEN-1:0] host_tcm_rdata;

  mbp_ctl u_ctl (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .hard_rst_ni     (rst_ni),
      .core_in_reset_i (core_rst),
      .alu_present_i   (1'b1),
      .mac_present_i   (1'b1),
      .cgen_present_i  (HAS_CGEN),
      .bfly_present_i  (HAS_BUTTERFLY),
      .regbus          (ctl_bus),
      .alu_vq          (alu_vq),
      .mac_vq          (mac_vq),
      .job             (job),
      .host_tcm_req_i  (host_tcm_req),
      .host_tcm_we_i   (host_tcm_we),
      .host_tcm_addr_i (host_tcm_addr),
      .host_tcm_wdata_i(host_tcm_wdata),
      .host_tcm_wstrb_i(host_tcm_wstrb),
      .host_tcm_rdata_o(host_tcm_rdata)
  );

  // ==========================================================================
  // ALU cluster
  // ==========================================================================
  mbp_bank_if port_bus[NUM_PORTS] ();
  mbp_bank_if bank_bus[NUM_BANKS] ();
  mbp_code_if code ();

  logic alu_irq_fault;

  assign alu_faulted = alu_vq.faulted;

  mbp_alu_cluster u_alu (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .vq         (alu_vq),
      .port_a     (port_bus[PORT_ALU_A]),
      .port_b     (port_bus[PORT_ALU_B]),
      .port_s     (port_bus[PORT_ALU_S]),
      .code       (code),
      .regs       (page_bus[PAGE_VALU]),
      .irq_fault_o(alu_irq_fault)
  );

  // ==========================================================================
  // MAC cluster
  // ==========================================================================
  logic mac_irq_fault;
  logic mac_irq_fifo;

  assign mac_faulted = mac_vq.faulted;

  mbp_mac_cluster #(
      .HAS_BUTTERFLY(HAS_BUTTERFLY)
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .vq         (mac_vq),
      .port_a     (port_bus[PORT_MAC_A]),
      .port_b     (port_bus[PORT_MAC_B]),
      .port_s     (port_bus[PORT_MAC_S]),
      .regs       (page_bus[PAGE_VMAC]),
      .irq_fault_o(mac_irq_fault),
      .irq_fifo_o (mac_irq_fifo)
  );

  // ==========================================================================
  // Code generator
  // ==========================================================================
  if (HAS_CGEN) begin : g_cgen
    mbp_cgen u_cgen (
        .clk_i (clk_i),
        .rst_ni(core_rst_n),
        .bus   (page_bus[PAGE_CGEN]),
        .code  (code)
    );
  end else begin : g_no_cgen
    logic unused_code;

    // Context code sources trap without the unit, so the chips are never used
    assign code.present              = 1'b0;
    assign code.chip                 = '0;
    assign unused_code               = code.advance || (code.count != '0);
    assign page_bus[PAGE_CGEN].err   = 1'b0;
    assign page_bus[PAGE_CGEN].rdata = '0;
  end

  // ==========================================================================
  // Sample memory and crossbar
  // ==========================================================================
  mbp_own_if own ();

  mbp_xbar u_xbar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_rst_i     (core_rst),
      .core_rst_next_i(core_rst_next),
      .regbus         (page_bus[PAGE_XBAR]),
      .own            (own),
      .ports          (port_bus),
      .banks          (bank_bus)
  );

  mbp_mem u_mem (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .banks (bank_bus)
  );

  // ==========================================================================
  // DMA, host slave and mailbox
  // ==========================================================================
  logic dma_irq_done;
  logic dma_irq_error;
  logic mbx_irq_h2c;
  logic mbx_irq_c2h;

  mbp_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_bus        (page_bus[PAGE_DMA]),
      .bank_port      (port_bus[PORT_DMA]),
      .own            (own),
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
      .busy_o         (dma_busy),
      .irq_done_o     (dma_irq_done),
      .irq_error_o    (dma_irq_error)
  );

  mbp_dma_host u_host (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_in_reset_i (core_rst),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .tcm_req_o       (host_tcm_req),
      .tcm_we_o        (host_tcm_we),
      .tcm_addr_o      (host_tcm_addr),
      .tcm_wdata_o     (host_tcm_wdata),
      .tcm_wstrb_o     (host_tcm_wstrb),
      .tcm_rdata_i     (host_tcm_rdata),
      .reg_req_o       (host_reg_req),
      .reg_we_o        (host_reg_we),
      .reg_addr_o      (host_reg_addr),
      .reg_wdata_o     (host_reg_wdata),
      .reg_gnt_i       (host_reg_gnt),
      .reg_err_i       (host_reg_err),
      .reg_rdata_i     (host_reg_rdata)
  );

  mbp_dma_mbx u_mbx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .bus      (page_bus[PAGE_MBX]),
      .irq_h2c_o(mbx_irq_h2c),
      .irq_c2h_o(mbx_irq_c2h)
  );

  // ==========================================================================
  // Front end
  // ==========================================================================
  mbp_evt_if samples ();

  logic [NUM_CHANNELS-1:0] fe_irq_overrun;

  if (HAS_DFE) begin : g_dfe
    mbp_dfe u_dfe (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .regbus              (page_bus[PAGE_DFE]),
        .own                 (own),
        .port0               (port_bus[PORT_FE0]),
        .port1               (port_bus[PORT_FE1]),
        .port2               (port_bus[PORT_FE2]),
        .port3               (port_bus[PORT_FE3]),
        .evt                 (samples),
        .s_axis_ant0_tdata_i (s_axis_ant0_tdata_i),
        .s_axis_ant0_tvalid_i(s_axis_ant0_tvalid_i),
        .s_axis_ant0_tready_o(s_axis_ant0_tready_o),
        .s_axis_ant1_tdata_i (s_axis_ant1_tdata_i),
        .s_axis_ant1_tvalid_i(s_axis_ant1_tvalid_i),
        .s_axis_ant1_tready_o(s_axis_ant1_tready_o),
        .s_axis_ant2_tdata_i (s_axis_ant2_tdata_i),
        .s_axis_ant2_tvalid_i(s_axis_ant2_tvalid_i),
        .s_axis_ant2_tready_o(s_axis_ant2_tready_o),
        .s_axis_ant3_tdata_i (s_axis_ant3_tdata_i),
        .s_axis_ant3_tvalid_i(s_axis_ant3_tvalid_i),
        .s_axis_ant3_tready_o(s_axis_ant3_tready_o),
        .irq_ovr0_o          (fe_irq_overrun[0]),
        .irq_ovr1_o          (fe_irq_overrun[1]),
        .irq_ovr2_o          (fe_irq_overrun[2]),
        .irq_ovr3_o          (fe_irq_overrun[3])
    );
  end else begin : g_no_dfe
    assign page_bus[PAGE_DFE].err   = 1'b0;
    assign page_bus[PAGE_DFE].rdata = '0;
    assign s_axis_ant0_tready_o     = 1'b0;
    assign s_axis_ant1_tready_o     = 1'b0;
    assign s_axis_ant2_tready_o     = 1'b0;
    assign s_axis_ant3_tready_o     = 1'b0;
    assign samples.stored           = '0;
    assign samples.index            = '0;
    assign samples.next_index       = '0;
    assign samples.guard_index      = '0;
    assign samples.running          = '0;
    assign fe_irq_overrun           = '0;

    // Front-end ports stay idle
    for (genvar p = int'(PORT_FE0); p <= int'(PORT_FE3); p++) begin : g_idle_port
      assign port_bus[p].req   = 1'b0;
      assign port_bus[p].open  = 1'b0;
      assign port_bus[p].write = 1'b0;
      assign port_bus[p].bank  = '0;
      assign port_bus[p].desc  = '0;
      assign port_bus[p].count = '0;
      assign port_bus[p].wdata = '0;
    end
  end

  // ==========================================================================
  // Triggers and interrupts
  // ==========================================================================
  mbp_irq_if irq ();

  always_comb begin
    irq.set                = '0;
    irq.set[IRQ_ALU_FAULT] = alu_irq_fault;
    irq.set[IRQ_MAC_FAULT] = mac_irq_fault;
    irq.set[IRQ_MAC_FIFO]  = mac_irq_fifo;
    irq.set[IRQ_DMA_DONE]  = dma_irq_done;
    irq.set[IRQ_DMA_ERROR] = dma_irq_error;
    irq.set[IRQ_H2C_BELL]  = mbx_irq_h2c;
    irq.set[IRQ_C2H_BELL]  = mbx_irq_c2h;
    irq.set[IRQ_FE0_OVR]   = fe_irq_overrun[0];
    irq.set[IRQ_FE1_OVR]   = fe_irq_overrun[1];
    irq.set[IRQ_FE2_OVR]   = fe_irq_overrun[2];
    irq.set[IRQ_FE3_OVR]   = fe_irq_overrun[3];
  end

  mbp_evt u_evt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .core_rst_i(core_rst),
      .regbus    (page_bus[PAGE_EVT]),
      .evt       (samples),
      .job       (job),
      .irq       (irq),
      .irq_o     (irq_o)
  );

endmodule
