// ============================================================================
// mbp_evt_bind.sv  Binds the trigger unit checker
// ============================================================================

bind mbp_evt mbp_evt_chk u_evt_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .core_rst_i(core_rst_i),
    .start     (job.start),
    .wfi_wait  (job.wfi_wait),
    .fire      (u_trig.fire),
    .started   (u_trig.started),
    .armed     (u_trig.armed_q),
    .irq_o     (irq_o),
    .status    (status),
    .en_host   (en_host)
);

bind mbp_evt mbp_evt_cover u_evt_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (job.start),
    .fire_i        (u_trig.fire),
    .started_i     (u_trig.started),
    .status_set_i  (irq_set[mbp_pkg::NUM_IRQ-1:0]),
    .status_clear_i(status_clear[mbp_pkg::NUM_IRQ-1:0])
);
