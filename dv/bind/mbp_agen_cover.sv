// ============================================================================
// mbp_agen_cover.sv  Test plan cover point of circular streams
// ============================================================================

module mbp_agen_cover
  import mbp_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               step_i,
    input logic                               circular_i,
    input logic                               falling_i,
    input logic [          2:0]               count_i,
    input logic [SUBBLOCKS-1:0][OFFSET_W-1:0] offset_i
);

  // ==========================================================================
  // Wrap inside a step
  // ==========================================================================

  // Element k of a step lies behind element k-1 only when the stream turns
  // at a buffer end between them, so the wrap falls inside one operation
  logic [SUBBLOCKS-1:0] behind;

  always_comb begin
    behind = '0;
    for (int k = 1; k < SUBBLOCKS; k++) begin
      behind[k] = (k < 32'(count_i)) &&
          (falling_i ? (offset_i[k] > offset_i[k-1]) : (offset_i[k] < offset_i[k-1]));
    end
  end

  cover_circ_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && circular_i && (behind != '0));

endmodule
