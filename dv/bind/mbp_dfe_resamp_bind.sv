// ============================================================================
// mbp_dfe_resamp_bind.sv  Binds the resampler checker
// ============================================================================

bind mbp_dfe_resamp mbp_dfe_resamp_chk u_resamp_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear_i),
    .enable_i  (enable_i),
    .in_valid_i(in_valid_i),
    .busy_o    (busy_o),
    .first     (first_q),
    .second    (second_q),
    .multiplier(multiplier_q),
    .operands  ({g_part[1].operand_q, g_part[0].operand_q})
);
