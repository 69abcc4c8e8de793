// ============================================================================
// mbp_vlsu_cover.sv  Test plan cover points of context codes
// ============================================================================

module mbp_vlsu_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic corr_i,
    input logic one_i,
    input logic two_i,
    input logic bcast_i
);

  // ==========================================================================
  // Correlation on context codes
  // ==========================================================================
  cover_corr_ctx_one :
  cover property (@(posedge clk_i) disable iff (!rst_ni) corr_i && one_i);

  cover_corr_ctx_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni) corr_i && two_i);

  cover_corr_ctx_bcast :
  cover property (@(posedge clk_i) disable iff (!rst_ni) corr_i && bcast_i);

endmodule
