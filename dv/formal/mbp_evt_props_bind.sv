// ============================================================================
// mbp_evt_props_bind.sv  Binds the job start and guard proof properties
// ============================================================================

bind mbp_evt mbp_evt_props u_evt_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .core_rst_i    (core_rst_i),
    .wfi_wait_i    (job.wfi_wait),
    .start_i       (job.start),
    .fire_i        (u_trig.fire),
    .started_i     (u_trig.started),
    .guard_index_i (evt.guard_index),
    .running_i     (evt.running),
    .trig_index_i  (trig_index_q),
    .trig_channel_i(trig_channel_q),
    .armed_i       (armed),
    .guard_i       (guard_q),
    .irq_allow_i   (job.irq_allow),
    .watch_i       (mbp_evt_formal_top.watch_i),
    .pending_i     (u_trig.pending_q),
    .head_valid_i  (u_trig.head_valid_q),
    .head_trig_i   (u_trig.head_trig_q)
);
