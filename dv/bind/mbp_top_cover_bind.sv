// ============================================================================
// mbp_top_cover_bind.sv  Binds the register bus and job cover points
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

bind mbp_top mbp_job_cover u_job_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wfi_enter_i(u_ctl.wfi_enter),
    .in_job_i   (u_ctl.in_job_q),
    .retire_i   (u_ctl.mem_retire),
    .fire_i     (u_evt.u_trig.fire)
);
