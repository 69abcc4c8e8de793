// ============================================================================
// mbp_top_cover_bind.sv  Binds the register bus cover points
// ============================================================================

bind mbp_regdec mbp_regdec_cover u_regdec_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ctl_req_i   (ctl_bus.req),
    .ctl_we_i    (ctl_bus.we),
    .ctl_addr_i  (ctl_bus.addr),
    .ctl_wdata_i (ctl_bus.wdata),
    .host_req_i  (host_req_i),
    .host_we_i   (host_we_i),
    .host_addr_i (host_addr_i),
    .host_wdata_i(host_wdata_i)
);
