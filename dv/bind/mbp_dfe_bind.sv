// ============================================================================
// mbp_dfe_bind.sv  Binds the front-end channel checker
// ============================================================================

bind mbp_dfe_chan mbp_dfe_chk u_dfe_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable       (cfg_i.enable),
    .in_reset     (cfg_i.reset),
    .tvalid       (tvalid_i),
    .tready       (tready_o),
    .in_push      (in_push),
    .in_pop       (in_pop),
    .in_full      (in_full),
    .in_empty     (in_empty),
    .out_push     (out_push),
    .out_pop      (out_pop),
    .out_full     (out_full),
    .out_empty    (out_empty),
    .arrive       (arrive),
    .arrive_index (arrival.index),
    .lost         (out_lost),
    .overrun      (overrun_o),
    .present      (present),
    .present_index(candidate.index),
    .present_bank (candidate.bank),
    .write        (port.write),
    .open         (port.open),
    .owner        (own.owner),
    .fe_refused   (own.refused[OWNER_FE]),
    .stored       (stored_o),
    .running      (running_o),
    .next_index   (next_index_o),
    .guard_index  (guard_index_o)
);

bind mbp_dfe_chan mbp_dfe_cover u_dfe_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .decim_log2_i(cfg_i.decim_log2),
    .store_i     (port.req),
    .refused_i   (port.refused),
    .overrun_i   (overrun_o)
);
