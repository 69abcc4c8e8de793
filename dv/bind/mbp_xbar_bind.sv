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
    .offset_i(offset),
    .mode_q  (u_agen.mode_q),
    .hit     (hit),
    .sub_ce  (sub_ce),
    .rvalid_o(rvalid_o),
    .rcount_o(rcount_o)
);

bind mbp_xbar mbp_xbar_cover u_xbar_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .command_i     (regbus.req && regbus.we && regbus.addr[mbp_pkg::PAGE_AW-1:0] == mbp_pkg::XBAR_OWN_CMD),
    .command_ok_i  (!regbus.err),
    .command_bank_i(regbus.wdata[mbp_pkg::OWN_CMD_BANK_LSB+:mbp_pkg::BANK_W]),
    .owner_i       (owner),
    .bank_req_i    (bank_req),
    .bank_rvalid_i (bank_rvalid),
    .live_i        (live),
    .select_i      (in_select_q),
    .grant_i       (grant)
);

bind mbp_mem_agen mbp_agen_cover u_agen_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .step_i    (step_i),
    .open_i    (open_i),
    .circular_i(open_i ? (desc_i.mode == mbp_pkg::AMODE_CIRC) : (mode_q == mbp_pkg::AMODE_CIRC)),
    .falling_i (open_i ? open_falling : falling_q),
    .paired_i  (open_i ? desc_i.mode == mbp_pkg::AMODE_PAIRED : mode_q == mbp_pkg::AMODE_PAIRED),
    .jump_i    (desc_i.span),
    .count_i   (count_i),
    .offset_i  (offset_o)
);
