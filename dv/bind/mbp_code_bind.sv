// ============================================================================
// mbp_code_bind.sv  Binds the code feed checker to the ALU load path
// ============================================================================

bind mbp_vlsu mbp_code_chk u_code_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .present_i       (code.present),
    .advance_i       (code.advance),
    .count_i         (code.count),
    .step_presented_i(port_a.req),
    .step_count_i    (port_a.count),
    .context_code_i  (step_p_q.csrc != CSRC_INSTR),
    .bcast_i         (step_p_q.mode == LOAD_BCAST)
);

bind mbp_vlsu mbp_vlsu_cover u_vlsu_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .corr_i (port_a.req && step_p_q.csrc != mbp_pkg::CSRC_INSTR && step_p_q.op == 7'(mbp_pkg::ALU_CORR)),
    .one_i  (step_p_q.mode == mbp_pkg::LOAD_ONE),
    .two_i  (step_p_q.mode == mbp_pkg::LOAD_TWO),
    .bcast_i(step_p_q.mode == mbp_pkg::LOAD_BCAST)
);
