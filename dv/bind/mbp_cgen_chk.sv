// ============================================================================
// mbp_cgen_chk.sv  Code generator feed, write and jump assertions
// ============================================================================

module mbp_cgen_chk
  import mbp_pkg::*;
  import mbp_cgen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Code feed
    input logic                                         advance_i,
    input logic  [STEP_COUNT_W-1:0]                     count_i,
    input code_t [     NUM_CTX-1:0][CHIPS_PER_STEP-1:0] chip_i,

    // Write and jump pipeline
    input cwrite_t               write_1_i,
    input cwrite_t               write_2_i,
    input logic                  jump_start_i,
    input logic                  plan_valid_i,
    input logic    [NUM_CTX-1:0] land_sel_i,
    input pick_t                 pick_a_i,
    input pick_t                 pick_b_i
);

  // ==========================================================================
  // Code feed
  // ==========================================================================
  count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> count_i inside {[1 : 4]})
  else $error("cgen: advance by %0d chips", count_i);

  feed_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      advance_i
  ) && !$isunknown(
      chip_i
  ))
  else $error("cgen: unknown advance or chip");

  // ==========================================================================
  // Write pipeline
  // ==========================================================================
  write_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_1_i.valid |=> write_2_i.valid)
  else $error("cgen: a write left the pipeline early");

  jump_follows_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jump_start_i |=> plan_valid_i && write_1_i.valid && (write_1_i.creg == CREG_JUMP_N))
  else $error("cgen: jump planned without its write");

  jump_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_valid_i |=> $onehot(land_sel_i))
  else $error("cgen: jump planned but not landed on one context");

  pick_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_a_i == {PICK_GROUPS{land_sel_i}} && pick_b_i == {PICK_GROUPS{land_sel_i}})
  else $error("cgen: landing picks differ from the landing select");

  land_after_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (land_sel_i != '0) |-> $past(
      plan_valid_i
  ))
  else $error("cgen: jump landed without a plan");

  // A landing replaces the advanced state, so no state write may reach the
  // same context in that cycle
  land_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (land_sel_i != '0) |-> !(write_2_i.valid && land_sel_i[write_2_i.ctx] &&
                                (write_2_i.creg inside {CREG_STATE_A, CREG_STATE_B, CREG_OVSF})))
  else $error("cgen: jump landing and state write on one context");

endmodule
