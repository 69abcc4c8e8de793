// ============================================================================
// mbp_cmac_cover.sv  Test plan cover points of the MAC datapath
// ============================================================================

module mbp_cmac_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic element_i,
    input logic bfly_i,
    input logic quad_i,
    input logic quad_conj_i,
    input logic quad_lane_i,
    input logic push_i,
    input logic full_i
);

  // ==========================================================================
  // Butterfly and search
  // ==========================================================================
  cover_bfly_stage :
  cover property (@(posedge clk_i) disable iff (!rst_ni) element_i && bfly_i);

  cover_bfly4_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quad_i);

  cover_bfly4_conj :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quad_conj_i);

  // Three butterflies in a row span two pairs
  cover_bfly4_pairs_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quad_lane_i [* 3]);

  cover_search_push_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && full_i);

endmodule
