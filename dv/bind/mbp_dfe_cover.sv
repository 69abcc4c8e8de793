// ============================================================================
// mbp_dfe_cover.sv  Test plan cover points of a front-end channel
// ============================================================================

module mbp_dfe_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] decim_log2_i,
    input logic       store_i,
    input logic       refused_i,
    input logic       overrun_i
);

  // A step presented in cycle p is refused in p+2 or written
  localparam int unsigned REFUSE_DELAY = 2;

  // ==========================================================================
  // Filter outputs by decimation
  // ==========================================================================

  // Each point waits for the bank to take the write
  cover_fir_store_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (store_i && decim_log2_i == 2'd0) ##REFUSE_DELAY !refused_i);

  cover_fir_store_d2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (store_i && decim_log2_i == 2'd1) ##REFUSE_DELAY !refused_i);

  cover_fir_store_d4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (store_i && decim_log2_i == 2'd2) ##REFUSE_DELAY !refused_i);

  cover_fir_store_d8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (store_i && decim_log2_i == 2'd3) ##REFUSE_DELAY !refused_i);

  // ==========================================================================
  // Overrun
  // ==========================================================================
  cover_fe_overrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(overrun_i));

endmodule
