// ============================================================================
// mbp_evt_formal_bind.sv  Binds the interrupt guard assertions and cover point
// ============================================================================

bind mbp_evt mbp_evt_formal_sva u_evt_formal_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .guard_index_i (evt.guard_index),
    .running_i     (evt.running),
    .trig_index_i  (trig_index_q),
    .trig_channel_i(trig_channel_q),
    .armed_i       (armed),
    .guard_i       (guard_q),
    .irq_allow_i   (job.irq_allow)
);

bind mbp_evt mbp_evt_guard_cover u_evt_guard_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .next_index_i  (evt.next_index),
    .guard_index_i (evt.guard_index),
    .running_i     (evt.running),
    .trig_index_i  (trig_index_q),
    .trig_channel_i(trig_channel_q),
    .armed_i       (armed),
    .guard_i       (guard_q),
    .irq_allow_i   (job.irq_allow)
);
