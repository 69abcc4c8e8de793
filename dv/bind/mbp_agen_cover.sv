// ============================================================================
// mbp_agen_cover.sv  Test plan cover points of circular and paired streams
// ============================================================================

module mbp_agen_cover
  import mbp_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               step_i,
    input logic                               open_i,
    input logic                               circular_i,
    input logic                               falling_i,
    input logic                               paired_i,
    input logic [   SPAN_W-1:0]               jump_i,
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

  // ==========================================================================
  // Paired streams
  // ==========================================================================
  cover_paired_j4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(2));

  cover_paired_j8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(3));

  cover_paired_j16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(4));

  cover_paired_j32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(5));

  cover_paired_j64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(6));

  cover_paired_j128 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(7));

  cover_paired_j256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(8));

  cover_paired_j512 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(9));

  cover_paired_j1024 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(10));

  cover_paired_j2048 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && open_i && paired_i && jump_i == SPAN_W'(11));

  // A run that leaves the last sample of the bank goes on at offset 0
  cover_paired_bank_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      step_i && paired_i && count_i == 3'd2 && offset_i[0] == '1 && offset_i[1] == '0);

endmodule
