// ============================================================================
// mbp_dma_bind.sv  Binds the DMA checker
// ============================================================================

bind mbp_dma mbp_dma_chk #(
    .QUEUES(8)
) u_dma_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .awid(m_axi_awid_o),
    .awaddr(m_axi_awaddr_o),
    .awlen(m_axi_awlen_o),
    .awsize(m_axi_awsize_o),
    .awburst(m_axi_awburst_o),
    .awcache(m_axi_awcache_o),
    .awprot(m_axi_awprot_o),
    .awvalid(m_axi_awvalid_o),
    .awready(m_axi_awready_i),
    .wdata(m_axi_wdata_o),
    .wstrb(m_axi_wstrb_o),
    .wlast(m_axi_wlast_o),
    .wvalid(m_axi_wvalid_o),
    .wready(m_axi_wready_i),
    .bvalid(m_axi_bvalid_i),
    .bready(m_axi_bready_o),
    .arid(m_axi_arid_o),
    .araddr(m_axi_araddr_o),
    .arlen(m_axi_arlen_o),
    .arsize(m_axi_arsize_o),
    .arburst(m_axi_arburst_o),
    .arcache(m_axi_arcache_o),
    .arprot(m_axi_arprot_o),
    .arvalid(m_axi_arvalid_o),
    .arready(m_axi_arready_i),
    .rvalid(m_axi_rvalid_i),
    .rready(m_axi_rready_o),
    .rlast(m_axi_rlast_i),
    .bank_req(bank_port.req),
    .bank_write(bank_port.write),
    .bank_refused(bank_port.refused),
    .fault(fault),
    .running(run),
    .busy(busy_o),
    .overflow({
      u_fetch.u_queue.push_i && u_fetch.u_queue.full_o,
      u_rd.u_queue.push_i && u_rd.u_queue.full_o,
      u_rd.u_tags.push_i && u_rd.u_tags.full_o,
      u_wr.u_steps.push_i && u_wr.u_steps.full_o,
      u_wr.u_rows.push_i && u_wr.u_rows.full_o,
      u_wr.u_aw_queue.push_i && u_wr.u_aw_queue.full_o,
      u_wr.u_w_lengths.push_i && u_wr.u_w_lengths.full_o,
      u_wr.u_b_tags.push_i && u_wr.u_b_tags.full_o
    })
);

bind mbp_dma_plan mbp_dma_cover u_dma_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .load_held_i(cur_valid_q && cur_q.dir == mbp_pkg::DMA_DIR_LOAD && !ring_empty &&
                 ring_dir_q == mbp_pkg::DMA_DIR_SAVE)
);
