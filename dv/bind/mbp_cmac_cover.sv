// ============================================================================
// mbp_cmac_cover.sv  Test plan cover points of the MAC datapath
// ============================================================================

module mbp_cmac_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic element_i,
    input logic bfly_i,
    input logic push_i,
    input logic full_i
);

  // ==========================================================================
  // Butterfly and search
  // ==========================================================================
  cover_bfly_stage :
  cover property (@(posedge clk_i) disable iff (!rst_ni) element_i && bfly_i);

  cover_search_push_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && full_i);

endmodule
