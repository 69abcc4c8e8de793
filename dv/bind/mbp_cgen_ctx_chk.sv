// ============================================================================
// mbp_cgen_ctx_chk.sv  Code context state assertions
// ============================================================================

module mbp_cgen_ctx_chk
  import mbp_pkg::*;
  import mbp_cgen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     advance_i,
    input logic  [STEP_COUNT_W-1:0] count_i,
    input logic                     write_i,
    input creg_e                    write_reg_i,
    input logic                     jump_i,
    input lfsr_t                    low_a_i,
    input lfsr_t                    low_b_i,
    input lfsr_t                    state_a_i,
    input lfsr_t                    state_b_i
);

  logic quiet;

  // No write or landing that could set bits above the degree
  assign quiet = !jump_i && !(write_i && (write_reg_i inside {CREG_POLY_A, CREG_POLY_B, CREG_STATE_A,
                                                               CREG_STATE_B}));

  // ==========================================================================
  // Degree
  // ==========================================================================
  low_is_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((low_a_i & (low_a_i + 1'b1)) == '0) && ((low_b_i & (low_b_i + 1'b1)) == '0))
  else $error("cgen: degree mask is not a run of low ones");

  advance_clears_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && (count_i != '0) && quiet && low_a_i[0] |=> (state_a_i & ~low_a_i) == '0)
  else $error("cgen: LFSR A kept bits at or above its degree after an advance");

  advance_clears_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && (count_i != '0) && quiet && low_b_i[0] |=> (state_b_i & ~low_b_i) == '0)
  else $error("cgen: LFSR B kept bits at or above its degree after an advance");

  held_without_taps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet && !low_a_i[0] |=> $stable(
      state_a_i
  ))
  else $error("cgen: LFSR A moved with a zero polynomial");

  idle_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i && quiet |=> $stable(
      state_a_i
  ) && $stable(
      state_b_i
  ))
  else $error("cgen: state moved without a step");

endmodule
