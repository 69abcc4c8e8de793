// ============================================================================
// mbp_dma_cover.sv  Test plan cover point of descriptor order
// ============================================================================

module mbp_dma_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic load_held_i
);

  // ==========================================================================
  // Direction change
  // ==========================================================================
  cover_save_then_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_held_i);

endmodule
