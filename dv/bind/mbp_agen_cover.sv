// ============================================================================
// mbp_agen_cover.sv  Test plan cover points of circular and paired streams
// ============================================================================

module mbp_agen_cover
  import mbp_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              step_i,
    input logic                              open_i,
    input logic                              circular_i,
    input logic                              falling_i,
    input logic [OFFSET_W-1:0]               first_i,
    input logic [OFFSET_W-1:0]               last_first_i,
    input logic                              paired_i,
    input logic [  SPAN_W-1:0]               jump_i,
    input logic [         2:0]               count_i,
    input logic [         1:0][OFFSET_W-1:0] run_i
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
      step_i && paired_i && count_i == 3'd2 && run_i[0] == '1 && run_i[1] == '0);

endmodule
