// ============================================================================
// mbp_dfe_formal_bind.sv  Binds the front-end store proof assertions for simulation
// ============================================================================

bind mbp_dfe_chan mbp_dfe_formal_sva u_dfe_formal_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .count_lo_we_i  (count_lo_we_i),
    .count_hi_we_i  (count_hi_we_i),
    .count_wdata_i  (count_wdata_i),
    .count_i        (count_o),
    .tvalid_i       (tvalid_i),
    .tready_i       (tready_o),
    .owner_i        (own.owner),
    .pending_i      (own.pending),
    .pending_owner_i(own.pending_owner),
    .yield_i        (yield_i),
    .request_bank_i (request_bank_o),
    .req_i          (port.req),
    .open_i         (port.open),
    .write_i        (port.write),
    .bank_i         (port.bank),
    .offset_i       (port.desc.offset),
    .count_step_i   (port.count),
    .stored_i       (stored_o),
    .stored_index_i (stored_index_o),
    .next_index_i   (next_index_o),
    .guard_index_i  (guard_index_o),
    .running_i      (running_o),
    .overrun_i      (overrun_o),
    .lost_index_i   (lost_index_o),
    .out_empty_i    (u_out_fifo.empty_o)
);
