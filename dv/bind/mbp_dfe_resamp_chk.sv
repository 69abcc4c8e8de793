// ============================================================================
// mbp_dfe_resamp_chk.sv  Resampler input spacing and multiplier schedule
// ============================================================================

module mbp_dfe_resamp_chk
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic enable_i,
    input logic in_valid_i,
    input logic busy_o,

    // Stage tokens and multiplier operands
    input logic [               7:0] first,
    input logic [              10:0] second,
    input logic [    RS_SCALE_W-1:0] multiplier,
    input logic [2*RS_OPERAND_W-1:0] operands
);

  logic arrive;

  assign arrive = in_valid_i && enable_i && !clear_i;

  // ==========================================================================
  // Input spacing
  // ==========================================================================

  // The schedule keeps the two multipliers apart only for filter outputs at
  // least six cycles apart, the filter's own occupancy
  filter_outputs_six_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      rst_ni && arrive |=> !arrive [* 5])
  else mbp_tb_pkg::note_error($sformatf("%m: filter outputs closer than six cycles"));

  // ==========================================================================
  // Multiplier schedule
  // ==========================================================================
  logic [5:0] operand_loads;
  logic [5:0] products;
  logic [1:0] quotients;
  logic [1:0] roundings;
  logic [1:0] results;

  assign operand_loads = {arrive, second[0], first[1], second[2], first[3], second[4]};
  assign products      = {first[0], first[2], first[4], second[1], second[3], second[5]};
  assign quotients     = {first[5], second[6]};
  assign roundings     = {first[6], second[7]};
  assign results       = {first[7], second[10]};

  operand_load_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) $onehot0(operand_loads))
  else mbp_tb_pkg::note_error($sformatf("%m: two operand loads in one cycle"));

  product_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) $onehot0(products))
  else mbp_tb_pkg::note_error($sformatf("%m: two products in one cycle"));

  logic stage_clash;

  assign stage_clash = !$onehot0(quotients) || !$onehot0(roundings) || !$onehot0(results);

  result_stage_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) !stage_clash)
  else mbp_tb_pkg::note_error($sformatf("%m: two results in one stage"));

  second_follows_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) second[0] |-> first[0])
  else mbp_tb_pkg::note_error($sformatf("%m: second output without a first"));

  // ==========================================================================
  // Idle multipliers
  // ==========================================================================

  // The operands of an idle multiplier hold, so that nothing toggles. The
  // comparison is exact so that operands never loaded since reset count as held.
  // The operand registers have no reset and still take the load of a hard or
  // channel reset cycle, so the check starts only from a cycle out of reset.
  logic                      idle;
  logic                      changed;
  logic [    RS_SCALE_W-1:0] multiplier_q;
  logic [2*RS_OPERAND_W-1:0] operands_q;

  always_ff @(posedge clk_i) begin
    multiplier_q <= multiplier;
    operands_q   <= operands;
  end

  assign idle    = !arrive && !busy_o;
  assign changed = (multiplier !== multiplier_q) || (operands !== operands_q);

  operands_hold_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      rst_ni && !clear_i && idle |=> !changed)
  else mbp_tb_pkg::note_error($sformatf("%m: multiplier operands changed while idle"));

  disabled_makes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) !enable_i && !busy_o |=> !busy_o)
  else mbp_tb_pkg::note_error($sformatf("%m: output started while disabled"));

endmodule
