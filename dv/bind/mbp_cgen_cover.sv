// ============================================================================
// mbp_cgen_cover.sv  Test plan cover points of a code context
// ============================================================================

module mbp_cgen_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic stepping_i,
    input logic write_i,
    input logic jump_i
);

  // ==========================================================================
  // Writes beside a running operation
  // ==========================================================================

  // The write and the jump land on this context in a cycle in which a step
  // of the running operation advances it
  cover_ctx_write_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_i && stepping_i);

  cover_jump_mid_vector :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jump_i && stepping_i);

endmodule
