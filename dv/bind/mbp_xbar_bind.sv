// ============================================================================
// mbp_xbar_bind.sv  Checker bindings for the crossbar and banks
// ============================================================================

bind mbp_xbar mbp_xbar_chk u_xbar_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .core_rst_i   (core_rst_i),
    .reg_req      (regbus.req),
    .reg_we       (regbus.we),
    .reg_addr     (regbus.addr),
    .reg_wdata    (regbus.wdata),
    .reg_err      (regbus.err),
    .owner        (owner),
    .own_pending  (own.pending),
    .own_refused  (own.refused),
    .bank_req     (bank_req),
    .live         (live),
    .grant        (grant),
    .in_req_q     (in_req_q),
    .in_open_q    (in_open_q),
    .in_select_q  (in_select_q),
    .accept       (accept),
    .in_write_q   (in_write_q),
    .in_count_q   (in_count_q),
    .out_rvalid_q (out_rvalid_q),
    .out_rcount_q (out_rcount_q),
    .out_refused_q(out_refused_q)
);

bind mbp_mem_bank mbp_mem_chk u_mem_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .open_i  (open_i),
    .write_i (write_i),
    .desc_i  (desc_i),
    .count_i (count_i),
    .mode_q  (u_agen.mode_q),
    .hit     (hit),
    .sub_ce  (sub_ce),
    .rvalid_o(rvalid_o),
    .rcount_o(rcount_o)
);
