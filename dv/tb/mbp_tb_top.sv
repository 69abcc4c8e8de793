// ============================================================================
// mbp_tb_top.sv  Top-level testbench of mbp_top
// ============================================================================

module tb #(
    parameter bit HAS_DFE       = 1'b1,
    parameter bit HAS_CGEN      = 1'b1,
    parameter bit HAS_BUTTERFLY = 1'b1
);

  import mbp_tb_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned POLL_CYCLES = 64;
  localparam int unsigned ABSENT_BEATS = 256;
  localparam logic [31:0] PASS_CODE = 32'd1;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  mbp_tb_clkrst #(
      .RESET_CYCLES(RESET_CYCLES)
  ) clkrst (
      .clk_o  (clk),
      .rst_no (rst_n),
      .cycle_o(cycle)
  );

  mbp_watchdog watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  // ==========================================================================
  // Ports of the block
  // ==========================================================================
  logic [ 17:0] s_axil_awaddr;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [ 17:0] s_axil_araddr;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;

  logic [  3:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic [ 31:0] s_axis_ant0_tdata;
  logic         s_axis_ant0_tvalid;
  logic         s_axis_ant0_tready;
  logic [ 31:0] s_axis_ant1_tdata;
  logic         s_axis_ant1_tvalid;
  logic         s_axis_ant1_tready;
  logic [ 31:0] s_axis_ant2_tdata;
  logic         s_axis_ant2_tvalid;
  logic         s_axis_ant2_tready;
  logic [ 31:0] s_axis_ant3_tdata;
  logic         s_axis_ant3_tvalid;
  logic         s_axis_ant3_tready;

  logic         irq;

  // ==========================================================================
  // Block under test
  // ==========================================================================
  // A synthesized netlist has no parameters, and its build is fixed
  mbp_top #(
`ifndef MBP_GLS
      .HAS_DFE      (HAS_DFE),
      .HAS_CGEN     (HAS_CGEN),
      .HAS_BUTTERFLY(HAS_BUTTERFLY)
`endif
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axil_awaddr_i     (s_axil_awaddr),
      .s_axil_awvalid_i    (s_axil_awvalid),
      .s_axil_awready_o    (s_axil_awready),
      .s_axil_wdata_i      (s_axil_wdata),
      .s_axil_wstrb_i      (s_axil_wstrb),
      .s_axil_wvalid_i     (s_axil_wvalid),
      .s_axil_wready_o     (s_axil_wready),
      .s_axil_bresp_o      (s_axil_bresp),
      .s_axil_bvalid_o     (s_axil_bvalid),
      .s_axil_bready_i     (s_axil_bready),
      .s_axil_araddr_i     (s_axil_araddr),
      .s_axil_arvalid_i    (s_axil_arvalid),
      .s_axil_arready_o    (s_axil_arready),
      .s_axil_rdata_o      (s_axil_rdata),
      .s_axil_rresp_o      (s_axil_rresp),
      .s_axil_rvalid_o     (s_axil_rvalid),
      .s_axil_rready_i     (s_axil_rready),
      .m_axi_awid_o        (m_axi_awid),
      .m_axi_awaddr_o      (m_axi_awaddr),
      .m_axi_awlen_o       (m_axi_awlen),
      .m_axi_awsize_o      (m_axi_awsize),
      .m_axi_awburst_o     (m_axi_awburst),
      .m_axi_awcache_o     (m_axi_awcache),
      .m_axi_awprot_o      (m_axi_awprot),
      .m_axi_awvalid_o     (m_axi_awvalid),
      .m_axi_awready_i     (m_axi_awready),
      .m_axi_wdata_o       (m_axi_wdata),
      .m_axi_wstrb_o       (m_axi_wstrb),
      .m_axi_wlast_o       (m_axi_wlast),
      .m_axi_wvalid_o      (m_axi_wvalid),
      .m_axi_wready_i      (m_axi_wready),
      .m_axi_bid_i         (m_axi_bid),
      .m_axi_bresp_i       (m_axi_bresp),
      .m_axi_bvalid_i      (m_axi_bvalid),
      .m_axi_bready_o      (m_axi_bready),
      .m_axi_arid_o        (m_axi_arid),
      .m_axi_araddr_o      (m_axi_araddr),
      .m_axi_arlen_o       (m_axi_arlen),
      .m_axi_arsize_o      (m_axi_arsize),
      .m_axi_arburst_o     (m_axi_arburst),
      .m_axi_arcache_o     (m_axi_arcache),
      .m_axi_arprot_o      (m_axi_arprot),
      .m_axi_arvalid_o     (m_axi_arvalid),
      .m_axi_arready_i     (m_axi_arready),
      .m_axi_rid_i         (m_axi_rid),
      .m_axi_rdata_i       (m_axi_rdata),
      .m_axi_rresp_i       (m_axi_rresp),
      .m_axi_rlast_i       (m_axi_rlast),
      .m_axi_rvalid_i      (m_axi_rvalid),
      .m_axi_rready_o      (m_axi_rready),
      .s_axis_ant0_tdata_i (s_axis_ant0_tdata),
      .s_axis_ant0_tvalid_i(s_axis_ant0_tvalid),
      .s_axis_ant0_tready_o(s_axis_ant0_tready),
      .s_axis_ant1_tdata_i (s_axis_ant1_tdata),
      .s_axis_ant1_tvalid_i(s_axis_ant1_tvalid),
      .s_axis_ant1_tready_o(s_axis_ant1_tready),
      .s_axis_ant2_tdata_i (s_axis_ant2_tdata),
      .s_axis_ant2_tvalid_i(s_axis_ant2_tvalid),
      .s_axis_ant2_tready_o(s_axis_ant2_tready),
      .s_axis_ant3_tdata_i (s_axis_ant3_tdata),
      .s_axis_ant3_tvalid_i(s_axis_ant3_tvalid),
      .s_axis_ant3_tready_o(s_axis_ant3_tready),
      .irq_o               (irq)
  );

  // ==========================================================================
  // Models around the block
  // ==========================================================================
  mbp_axil_master host (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .awaddr_o (s_axil_awaddr),
      .awvalid_o(s_axil_awvalid),
      .awready_i(s_axil_awready),
      .wdata_o  (s_axil_wdata),
      .wstrb_o  (s_axil_wstrb),
      .wvalid_o (s_axil_wvalid),
      .wready_i (s_axil_wready),
      .bresp_i  (s_axil_bresp),
      .bvalid_i (s_axil_bvalid),
      .bready_o (s_axil_bready),
      .araddr_o (s_axil_araddr),
      .arvalid_o(s_axil_arvalid),
      .arready_i(s_axil_arready),
      .rdata_i  (s_axil_rdata),
      .rresp_i  (s_axil_rresp),
      .rvalid_i (s_axil_rvalid),
      .rready_o (s_axil_rready)
  );

  mbp_axi_mem sysmem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awcache_i(m_axi_awcache),
      .awprot_i (m_axi_awprot),
      .awvalid_i(m_axi_awvalid),
      .awready_o(m_axi_awready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .wvalid_i (m_axi_wvalid),
      .wready_o (m_axi_wready),
      .bid_o    (m_axi_bid),
      .bresp_o  (m_axi_bresp),
      .bvalid_o (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arburst_i(m_axi_arburst),
      .arcache_i(m_axi_arcache),
      .arprot_i (m_axi_arprot),
      .arvalid_i(m_axi_arvalid),
      .arready_o(m_axi_arready),
      .rid_o    (m_axi_rid),
      .rdata_o  (m_axi_rdata),
      .rresp_o  (m_axi_rresp),
      .rlast_o  (m_axi_rlast),
      .rvalid_o (m_axi_rvalid),
      .rready_i (m_axi_rready)
  );

  mbp_axis_source ant0 (
      .clk_i   (clk),
      .cycle_i (cycle),
      .tdata_o (s_axis_ant0_tdata),
      .tvalid_o(s_axis_ant0_tvalid),
      .tready_i(s_axis_ant0_tready)
  );

  mbp_axis_source #(
      .CHANNEL(1)
  ) ant1 (
      .clk_i   (clk),
      .cycle_i (cycle),
      .tdata_o (s_axis_ant1_tdata),
      .tvalid_o(s_axis_ant1_tvalid),
      .tready_i(s_axis_ant1_tready)
  );

  mbp_axis_source #(
      .CHANNEL(2)
  ) ant2 (
      .clk_i   (clk),
      .cycle_i (cycle),
      .tdata_o (s_axis_ant2_tdata),
      .tvalid_o(s_axis_ant2_tvalid),
      .tready_i(s_axis_ant2_tready)
  );

  mbp_axis_source #(
      .CHANNEL(3)
  ) ant3 (
      .clk_i   (clk),
      .cycle_i (cycle),
      .tdata_o (s_axis_ant3_tdata),
      .tvalid_o(s_axis_ant3_tvalid),
      .tready_i(s_axis_ant3_tready)
  );

  // Build without the front end
  if (!HAS_DFE) begin : g_absent_front_end
    a_absent_tready :
    assert property (@(posedge clk) !(s_axis_ant0_tready || s_axis_ant1_tready ||
                                      s_axis_ant2_tready || s_axis_ant3_tready))
    else $error("tready raised in the build without the front end");
  end

  mbp_irq_monitor irq_monitor (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cycle_i(cycle),
      .irq_i  (irq)
  );

  // ==========================================================================
  // Protocol checkers
  // ==========================================================================
  mbp_tb_handshake_checker #(
      .WIDTH         (18),
      .NAME          ("s_axil aw"),
      .READY_FROM_DUT(1'b1)
  ) check_s_axil_aw (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_awvalid),
      .ready_i  (s_axil_awready),
      .payload_i(s_axil_awaddr)
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (36),
      .NAME          ("s_axil w"),
      .READY_FROM_DUT(1'b1)
  ) check_s_axil_w (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_wvalid),
      .ready_i  (s_axil_wready),
      .payload_i({s_axil_wdata, s_axil_wstrb})
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (2),
      .NAME          ("s_axil b"),
      .VALID_FROM_DUT(1'b1)
  ) check_s_axil_b (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_bvalid),
      .ready_i  (s_axil_bready),
      .payload_i(s_axil_bresp)
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (18),
      .NAME          ("s_axil ar"),
      .READY_FROM_DUT(1'b1)
  ) check_s_axil_ar (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_arvalid),
      .ready_i  (s_axil_arready),
      .payload_i(s_axil_araddr)
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (34),
      .NAME          ("s_axil r"),
      .VALID_FROM_DUT(1'b1)
  ) check_s_axil_r (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_rvalid),
      .ready_i  (s_axil_rready),
      .payload_i({s_axil_rdata, s_axil_rresp})
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (56),
      .NAME          ("m_axi aw"),
      .VALID_FROM_DUT(1'b1)
  ) check_m_axi_aw (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(m_axi_awvalid),
      .ready_i(m_axi_awready),
      .payload_i({
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
      })
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (145),
      .NAME          ("m_axi w"),
      .VALID_FROM_DUT(1'b1)
  ) check_m_axi_w (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (m_axi_wvalid),
      .ready_i  (m_axi_wready),
      .payload_i({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (6),
      .NAME          ("m_axi b"),
      .READY_FROM_DUT(1'b1)
  ) check_m_axi_b (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (m_axi_bvalid),
      .ready_i  (m_axi_bready),
      .payload_i({m_axi_bid, m_axi_bresp})
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (56),
      .NAME          ("m_axi ar"),
      .VALID_FROM_DUT(1'b1)
  ) check_m_axi_ar (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(m_axi_arvalid),
      .ready_i(m_axi_arready),
      .payload_i({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      })
  );

  mbp_tb_handshake_checker #(
      .WIDTH         (135),
      .NAME          ("m_axi r"),
      .READY_FROM_DUT(1'b1)
  ) check_m_axi_r (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (m_axi_rvalid),
      .ready_i  (m_axi_rready),
      .payload_i({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast})
  );

  // Core reset, DMA page writes and BUSY for the reset rules
  logic        core_in_reset;
  logic        dma_busy;
  logic        dma_page_write;
  logic [11:0] dma_page_offset;
  logic [31:0] dma_page_wdata;

`ifndef MBP_GLS
  assign core_in_reset = dut.core_rst;
  assign dma_busy = dut.u_dma.busy_o;
  assign dma_page_write = dut.page_bus[mbp_pkg::PAGE_DMA].req && dut.page_bus[mbp_pkg::PAGE_DMA].we;
  assign dma_page_offset = dut.page_bus[mbp_pkg::PAGE_DMA].addr[11:0];
  assign dma_page_wdata = dut.page_bus[mbp_pkg::PAGE_DMA].wdata;
`else
  // The netlist keeps the units' ports but flattens the register page
  // interface into one port a bit. Synthesis removes the data bits that the
  // DMA never reads, so only START and ABORT are taken.
  assign core_in_reset = dut.u_glb.core_rst_o;
  assign dma_busy = dut.u_dma.busy_o;
  assign dma_page_write = dut.u_dma.\reg_bus.req && dut.u_dma.\reg_bus.we ;
  assign dma_page_offset = {
    dut.u_dma.\reg_bus.addr[11] ,
    dut.u_dma.\reg_bus.addr[10] ,
    dut.u_dma.\reg_bus.addr[9] ,
    dut.u_dma.\reg_bus.addr[8] ,
    dut.u_dma.\reg_bus.addr[7] ,
    dut.u_dma.\reg_bus.addr[6] ,
    dut.u_dma.\reg_bus.addr[5] ,
    dut.u_dma.\reg_bus.addr[4] ,
    dut.u_dma.\reg_bus.addr[3] ,
    dut.u_dma.\reg_bus.addr[2] ,
    dut.u_dma.\reg_bus.addr[1] ,
    dut.u_dma.\reg_bus.addr[0]
  };
  assign dma_page_wdata = {30'd0, dut.u_dma.\reg_bus.wdata[1] , dut.u_dma.\reg_bus.wdata[0] };
`endif

  mbp_tb_reset_checker check_reset (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .core_in_reset_i     (core_in_reset),
      .s_axil_awaddr_i     (s_axil_awaddr),
      .s_axil_awvalid_i    (s_axil_awvalid),
      .s_axil_awready_i    (s_axil_awready),
      .s_axil_wvalid_i     (s_axil_wvalid),
      .s_axil_wready_i     (s_axil_wready),
      .s_axil_bresp_i      (s_axil_bresp),
      .s_axil_bvalid_i     (s_axil_bvalid),
      .s_axil_bready_i     (s_axil_bready),
      .s_axil_araddr_i     (s_axil_araddr),
      .s_axil_arvalid_i    (s_axil_arvalid),
      .s_axil_arready_i    (s_axil_arready),
      .s_axil_rresp_i      (s_axil_rresp),
      .s_axil_rvalid_i     (s_axil_rvalid),
      .s_axil_rready_i     (s_axil_rready),
      .m_axi_awvalid_i     (m_axi_awvalid),
      .m_axi_awready_i     (m_axi_awready),
      .m_axi_wvalid_i      (m_axi_wvalid),
      .m_axi_bready_i      (m_axi_bready),
      .m_axi_arvalid_i     (m_axi_arvalid),
      .m_axi_arready_i     (m_axi_arready),
      .m_axi_rready_i      (m_axi_rready),
      .s_axis_ant0_tready_i(s_axis_ant0_tready),
      .s_axis_ant1_tready_i(s_axis_ant1_tready),
      .s_axis_ant2_tready_i(s_axis_ant2_tready),
      .s_axis_ant3_tready_i(s_axis_ant3_tready),
      .dma_write_i         (dma_page_write),
      .dma_offset_i        (dma_page_offset),
      .dma_wdata_i         (dma_page_wdata),
      .dma_busy_i          (dma_busy)
  );

`ifdef MBP_GLS
  mbp_tb_known_checker check_known (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axil_awready_i    (s_axil_awready),
      .s_axil_wready_i     (s_axil_wready),
      .s_axil_bresp_i      (s_axil_bresp),
      .s_axil_bvalid_i     (s_axil_bvalid),
      .s_axil_arready_i    (s_axil_arready),
      .s_axil_rdata_i      (s_axil_rdata),
      .s_axil_rresp_i      (s_axil_rresp),
      .s_axil_rvalid_i     (s_axil_rvalid),
      .m_axi_awid_i        (m_axi_awid),
      .m_axi_awaddr_i      (m_axi_awaddr),
      .m_axi_awlen_i       (m_axi_awlen),
      .m_axi_awsize_i      (m_axi_awsize),
      .m_axi_awburst_i     (m_axi_awburst),
      .m_axi_awcache_i     (m_axi_awcache),
      .m_axi_awprot_i      (m_axi_awprot),
      .m_axi_awvalid_i     (m_axi_awvalid),
      .m_axi_wdata_i       (m_axi_wdata),
      .m_axi_wstrb_i       (m_axi_wstrb),
      .m_axi_wlast_i       (m_axi_wlast),
      .m_axi_wvalid_i      (m_axi_wvalid),
      .m_axi_bready_i      (m_axi_bready),
      .m_axi_arid_i        (m_axi_arid),
      .m_axi_araddr_i      (m_axi_araddr),
      .m_axi_arlen_i       (m_axi_arlen),
      .m_axi_arsize_i      (m_axi_arsize),
      .m_axi_arburst_i     (m_axi_arburst),
      .m_axi_arcache_i     (m_axi_arcache),
      .m_axi_arprot_i      (m_axi_arprot),
      .m_axi_arvalid_i     (m_axi_arvalid),
      .m_axi_rready_i      (m_axi_rready),
      .s_axis_ant0_tready_i(s_axis_ant0_tready),
      .s_axis_ant1_tready_i(s_axis_ant1_tready),
      .s_axis_ant2_tready_i(s_axis_ant2_tready),
      .s_axis_ant3_tready_i(s_axis_ant3_tready),
      .irq_i               (irq)
  );
`endif

  // ==========================================================================
  // Write response log
  // ==========================================================================

  // Controller cycle of every write response, from which the model places
  // DMA_DONE of a SAVE descriptor, because the DMA's timing is outside it
  int response_log = 0;
  int antenna_log = 0;

  initial begin
    string path;
    if ($value$plusargs("write_responses=%s", path)) begin
      response_log = $fopen(path, "w");
      if (response_log == 0) note_error($sformatf("cannot open %s", path));
    end
  end

  always @(posedge clk) begin
    if (response_log != 0 && mbp_tb_pkg::core_running && m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
      $fwrite(response_log, "%0d\n", mbp_tb_pkg::core_count);
    end
  end

  // ==========================================================================
  // Test state
  // ==========================================================================
  string                  test_name = "";
  string                  itcm_path = "";
  bit                     has_program = 1'b0;
  bit                     program_done = 1'b0;
  logic            [31:0] end_code = '0;
  longint unsigned        core_release_cycle = 0;
  bit                     poll_hold = 1'b0;

  // ==========================================================================
  // Test hooks
  // ==========================================================================

  // A test adds host-side actions in a hook file of its own that defines the
  // tasks hook_configure, hook_before_release, hook_running and
  // hook_after_end. hook_running runs beside the mailbox poll and must
  // return once program_done is set. The hook files of mbp_tb_hooks.svh, on
  // the include path with dv/tests/cases, are all built in and +hooks=NAME
  // picks one at run time, so one build serves every hook test.
  //
  // A file named with its quotes by the macro MBP_TB_HOOKS (for example
  // MBP_TB_HOOKS="dma_hooks.svh") is built in too and runs when no +hooks is
  // given. The gate-level testbench takes its hooks this way only, because
  // the netlist lacks the internal signals that some hook files watch.
  string                  hooks_name = "";
  bit                     has_hooks = 1'b0;

  task automatic unknown_hooks();
    $fatal(1, "+hooks=%s names no hook file of mbp_tb_hooks.svh", hooks_name);
  endtask

`ifndef MBP_GLS
  `include "mbp_tb_hooks.svh"
`endif

`ifdef MBP_TB_HOOKS
  if (1) begin : defined_hooks
    `include `MBP_TB_HOOKS
  end
`endif

  task automatic select_hooks();
    void'($value$plusargs("hooks=%s", hooks_name));
`ifdef MBP_GLS
    if (hooks_name != "") unknown_hooks();
`endif
`ifdef MBP_TB_HOOKS
    if (hooks_name != "") $fatal(1, "+hooks=%s given beside MBP_TB_HOOKS", hooks_name);
    has_hooks = 1'b1;
`else
    has_hooks = hooks_name != "";
`endif
    if (hooks_name != "") $display("hooks: %s", hooks_name);
  endtask

  task automatic run_hook_configure();
`ifndef MBP_GLS
    if (hooks_name != "") listed_hook_configure();
`endif
`ifdef MBP_TB_HOOKS
    defined_hooks.hook_configure();
`endif
  endtask

  task automatic run_hook_before_release();
`ifndef MBP_GLS
    if (hooks_name != "") listed_hook_before_release();
`endif
`ifdef MBP_TB_HOOKS
    defined_hooks.hook_before_release();
`endif
  endtask

  task automatic run_hook_running();
`ifndef MBP_GLS
    if (hooks_name != "") listed_hook_running();
`endif
`ifdef MBP_TB_HOOKS
    defined_hooks.hook_running();
`endif
  endtask

  task automatic run_hook_after_end();
`ifndef MBP_GLS
    if (hooks_name != "") listed_hook_after_end();
`endif
`ifdef MBP_TB_HOOKS
    defined_hooks.hook_after_end();
`endif
  endtask

  // ==========================================================================
  // Sequencer steps
  // ==========================================================================
  task automatic check_identity();
    logic [31:0] build = '0;
    build[BUILD_HAS_DFE] = HAS_DFE;
    build[BUILD_HAS_CGEN] = HAS_CGEN;
    build[BUILD_HAS_BUTTERFLY] = HAS_BUTTERFLY;
    host.read_check(HOST_GLB_ID, GLB_ID_VALUE);
    host.read_check(HOST_GLB_BUILD, build);
    host.read_check(HOST_GLB_CTRL, 32'(1) << CTRL_CORE_RST);
  endtask

  // The @ index of an image word counts 32-bit words from the base of its TCM
  task automatic load_tcm(input string name, input string path, input logic [17:0] base,
                          input int unsigned words_limit);
    hex_word_t image[longint unsigned];
    int words = read_hex_file(path, 32, image);
    if (words < 0) return;
    if (words == 0) begin
      note_error($sformatf("%s image %s holds no words", name, path));
      return;
    end
    foreach (image[index]) begin
      if (index >= longint'(words_limit)) begin
        note_error($sformatf("%s image %s has word 0x%0h past the end", name, path, index));
        return;
      end
      host.write(base + 18'(4 * index), image[index][31:0]);
    end
    $display("%s: %0d words loaded from %s", name, words, path);
  endtask

  // The core must be in reset, which is the state after a hard reset
  task automatic load_program();
    string dtcm_path;
    load_tcm("ITCM", itcm_path, HOST_ITCM_BASE, ITCM_WORDS);
    if ($value$plusargs("dtcm=%s", dtcm_path)) begin
      load_tcm("DTCM", dtcm_path, HOST_DTCM_BASE, DTCM_WORDS);
    end
  endtask

  task automatic release_core();
    host.write(HOST_GLB_CTRL, 32'd0);
    core_release_cycle = host.last_b_cycle;
    $display("core reset released, write response in cycle %0d", core_release_cycle);
  endtask

  task automatic hold_core();
    host.write(HOST_GLB_CTRL, 32'(1) << CTRL_CORE_RST);
  endtask

  // A schedule names the controller cycle of every beat; the model reads it
  // too. An antenna without a schedule or samples stays idle.
  task automatic start_antennas();
    string path;
    if ($value$plusargs("ant_log=%s", path)) begin
      antenna_log = $fopen(path, "w");
      if (antenna_log == 0) note_error($sformatf("cannot open %s", path));
    end
    if ($value$plusargs("ant0_schedule=%s", path)) ant0.load_schedule(path, antenna_log);
    if ($value$plusargs("ant1_schedule=%s", path)) ant1.load_schedule(path, antenna_log);
    if ($value$plusargs("ant2_schedule=%s", path)) ant2.load_schedule(path, antenna_log);
    if ($value$plusargs("ant3_schedule=%s", path)) ant3.load_schedule(path, antenna_log);
    if ($value$plusargs("reset_windows=%s", path)) begin
      ant0.load_reset_windows(path);
      ant1.load_reset_windows(path);
      ant2.load_reset_windows(path);
      ant3.load_reset_windows(path);
    end
    if ($value$plusargs("ant0=%s", path)) begin
      ant0.load(path);
      ant0.start();
    end
    if ($value$plusargs("ant1=%s", path)) begin
      ant1.load(path);
      ant1.start();
    end
    if ($value$plusargs("ant2=%s", path)) begin
      ant2.load(path);
      ant2.start();
    end
    if ($value$plusargs("ant3=%s", path)) begin
      ant3.load(path);
      ant3.start();
    end

    // Without the front end every antenna offers beats that must stay refused
    if (!HAS_DFE) begin
      for (int unsigned sample = 0; sample < ABSENT_BEATS; sample ++) begin
        ant0.push(32'(sample));
        ant1.push(32'(sample) ^ 32'h5555_5555);
        ant2.push(32'(sample) ^ 32'hAAAA_AAAA);
        ant3.push(~32'(sample));
      end
      ant0.start();
      ant1.start();
      ant2.start();
      ant3.start();
    end
  endtask

  // A poll cut off by a reset from a hook is repeated. A hook sets poll_hold
  // to keep the read channel free for accesses at exact cycles.
  task automatic wait_for_end();
    logic [31:0] value;
    logic [ 1:0] resp;
    forever begin
      repeat (POLL_CYCLES) @(posedge clk);
      wait (!poll_hold);
      host.try_read(HOST_MBX_C2H_MSG0, value, resp);
      if (host.read_aborted) continue;
      if (resp !== RESP_OKAY) begin
        note_error($sformatf("mailbox poll response %0d at cycle %0d", resp, cycle));
        program_done = 1'b1;
        return;
      end
      if (value !== '0) break;
    end
    end_code = value;
    program_done = 1'b1;
    if (value === PASS_CODE) begin
      $display("program passed, mailbox read in cycle %0d", host.last_r_cycle);
    end else begin
      note_error(
          $sformatf(
          "program failed with code 0x%h, mailbox read in cycle %0d", value, host.last_r_cycle));
    end
  endtask

  task automatic check_system_memory();
    string path;
    int unsigned mismatches;
    if ($value$plusargs("sysmem_out=%s", path)) sysmem.dump(path);
    if ($value$plusargs("sysmem_expect=%s", path)) begin
      sysmem.compare(path, mismatches);
      $display("system memory: %0d rows differ from %s", mismatches, path);
    end
  endtask

  task automatic finish_test();
    $display("host: %0d writes, %0d reads, %0d cut off by reset", host.write_count,
             host.read_count, host.abort_count);
    $display("system memory: %0d write and %0d read bursts, %0d error responses",
             sysmem.write_burst_count, sysmem.read_burst_count, sysmem.error_response_count);
    $display("system memory: at most %0d writes, %0d reads, %0d bursts outstanding",
             sysmem.max_outstanding_writes, sysmem.max_outstanding_reads,
             sysmem.max_outstanding_total);
    $display("antennas: %0d, %0d, %0d and %0d samples taken, %0d, %0d, %0d and %0d missed",
             ant0.accepted_count, ant1.accepted_count, ant2.accepted_count, ant3.accepted_count,
             ant0.missed_count, ant1.missed_count, ant2.missed_count, ant3.missed_count);
    $display("interrupt: %0d rising and %0d falling edges", irq_monitor.rise_cycles.size(),
             irq_monitor.fall_cycles.size());

`ifdef MBP_GLS
    check_known.finish();
`endif
    if (!HAS_DFE && (ant0.accepted_count + ant1.accepted_count + ant2.accepted_count
                     + ant3.accepted_count) != 0) begin
      note_error("an antenna beat was taken in the build without the front end");
    end
    if (antenna_log != 0) $fclose(antenna_log);
    if (response_log != 0) $fclose(response_log);
    if (pending_expected_errors() != 0) begin
      note_error($sformatf("%0d armed errors never fired", pending_expected_errors()));
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s%s", first_error, error_count > 1 ? $sformatf
               (" (and %0d more errors)", error_count - 1) : "");
      $fatal(1, "%0d errors", error_count);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin : sequencer
    string path;

    void'($value$plusargs("test=%s", test_name));
    has_program = $value$plusargs("itcm=%s", itcm_path) != 0;
    if ($value$plusargs("sysmem=%s", path)) sysmem.load(path);

    // Configure after time zero, so a hook overrides the plusargs of the models
    clkrst.hold_reset();
    select_hooks();
    run_hook_configure();
    clkrst.wait_cycles(RESET_CYCLES - 1);
    clkrst.release_reset();
    check_identity();
    if (has_program) load_program();
    run_hook_before_release();

    // The hooks run beside the mailbox poll, or alone without a program
    if (has_program) begin
      start_antennas();
      release_core();
    end else if (!has_hooks) begin
      note_error("no +itcm program and no test hooks");
    end
    fork
      if (has_program) wait_for_end();
      if (has_hooks) run_hook_running();
    join

    run_hook_after_end();
    check_system_memory();
    finish_test();
  end

endmodule
