// ============================================================================
// mbp_cgen_cover.sv  Test plan cover points of the code generator
// ============================================================================

module mbp_cgen_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic context_write_i,
    input logic jump_i
);

  // ==========================================================================
  // Writes beside a running operation
  // ==========================================================================
  cover_ctx_write_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) context_write_i && advance_i);

  cover_jump_mid_vector :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jump_i && advance_i);

endmodule
