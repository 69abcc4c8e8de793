// ============================================================================
// mbp_dfe_cover.sv  Test plan cover points of a front-end channel
// ============================================================================

module mbp_dfe_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] decim_log2_i,
    input logic       store_i,
    input logic       overrun_i
);

  // ==========================================================================
  // Filter outputs by decimation
  // ==========================================================================
  cover_fir_store_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_i && decim_log2_i == 2'd0);

  cover_fir_store_d2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_i && decim_log2_i == 2'd1);

  cover_fir_store_d4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_i && decim_log2_i == 2'd2);

  cover_fir_store_d8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_i && decim_log2_i == 2'd3);

  // ==========================================================================
  // Overrun
  // ==========================================================================
  cover_fe_overrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(overrun_i));

endmodule
