// ============================================================================
// mbp_agen_cover.sv  Test plan cover point of circular streams
// ============================================================================

module mbp_agen_cover
  import mbp_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                step_i,
    input logic                open_i,
    input logic                circular_i,
    input logic                falling_i,
    input logic [OFFSET_W-1:0] first_i,
    input logic [OFFSET_W-1:0] last_first_i
);

  // ==========================================================================
  // Wrap inside a vector
  // ==========================================================================

  // The first element of a continued step lies behind the first element of
  // the step before it only when the stream has turned at a buffer end.
  cover_circ_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      step_i && !open_i && circular_i &&
      (falling_i ? (first_i > last_first_i) : (first_i < last_first_i)));

endmodule
