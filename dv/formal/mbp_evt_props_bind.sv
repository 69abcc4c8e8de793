// ============================================================================
// mbp_evt_props_bind.sv  Binds the job start proof properties
// ============================================================================

bind mbp_evt mbp_evt_props u_evt_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .core_rst_i(core_rst_i),
    .wfi_wait_i(job.wfi_wait),
    .start_i   (job.start),
    .fire_i    (u_trig.fire),
    .started_i (u_trig.started)
);
