// ============================================================================
// mbp_cgen_bind.sv  Binds the code generator checkers
// ============================================================================

bind mbp_cgen mbp_cgen_chk u_cgen_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .advance_i   (code.advance),
    .count_i     (code.count),
    .chip_i      (code.chip),
    .write_1_i   (write_1_q),
    .write_2_i   (write_2_q),
    .jump_start_i(jump_start),
    .plan_valid_i(u_jump.plan_valid_q),
    .land_sel_i  (land_sel),
    .pick_a_i    (u_jump.pick_a_q),
    .pick_b_i    (u_jump.pick_b_q)
);

bind mbp_cgen_ctx mbp_cgen_ctx_chk u_cgen_ctx_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .advance_i  (advance_i),
    .count_i    (count_i),
    .write_i    (write_i),
    .write_reg_i(write_reg_i),
    .jump_i     (jump_i),
    .low_a_i    (low_a_q),
    .low_b_i    (low_b_q),
    .state_a_i  (state_a_q),
    .state_b_i  (state_b_q)
);

bind mbp_cgen_ctx mbp_cgen_cover u_cgen_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .stepping_i(stepping),
    .write_i   (write_i),
    .jump_i    (jump_i)
);
