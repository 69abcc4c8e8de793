// ============================================================================
// mbp_cmac_lane_chk.sv  MAC lane register hold assertions
// ============================================================================

module mbp_cmac_lane_chk
  import mbp_pkg::*;
  import mbp_cmac_pkg::*;
(
    input logic clk_i,

    input logic                       load_1_i,
    input logic                       load_2_i,
    input logic                       load_3_i,
    input logic                       acc_enable_i,
    input logic                       acc_clear_i,
    input logic        [SAMPLE_W-1:0] a_1_i,
    input split_prod_t                prod_rr_i,
    input wide_t                      value_re_i,
    input wide_t                      value_im_i,
    input prod_t                      scale_i,
    input wide_t                      out_re_i,
    input acc_t                       acc_re_i,
    input acc_t                       acc_im_i
);

  // The lane has no reset, so the checks start once every register was loaded
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (load_3_i) started_q <= 1'b1;
  end

  operands_hold :
  assert property (@(posedge clk_i) started_q && ($changed(
      a_1_i
  ) || $changed(
      prod_rr_i
  )) |-> $past(
      load_1_i
  ))
  else $error("cmac lane: stage 1 registers changed without a load");

  sums_hold :
  assert property (@(posedge clk_i) started_q && ($changed(
      value_re_i
  ) || $changed(
      value_im_i
  )) |-> $past(
      load_2_i
  ))
  else $error("cmac lane: stage 2 registers changed without a load");

  scale_holds :
  assert property (@(posedge clk_i) started_q && $changed(scale_i) |-> $past(load_2_i))
  else $error("cmac lane: DEMAP product w'a changed without a load");

  results_hold :
  assert property (@(posedge clk_i) started_q && $changed(out_re_i) |-> $past(load_3_i))
  else $error("cmac lane: stage 3 results changed without a load");

  acc_hold :
  assert property (@(posedge clk_i) started_q && ($changed(
      acc_re_i
  ) || $changed(
      acc_im_i
  )) |-> $past(
      acc_enable_i || acc_clear_i
  ))
  else $error("cmac lane: accumulator changed without an update or clear");

endmodule
