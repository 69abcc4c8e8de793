// ============================================================================
// mbp_code_chk.sv  Code feed consumption assertions at the ALU load path
// ============================================================================

module mbp_code_chk
  import mbp_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       present_i,
    input logic       advance_i,
    input logic [2:0] count_i,
    input logic       step_presented_i,
    input logic [2:0] step_count_i,
    input logic       context_code_i,
    input logic       bcast_i
);

  // ==========================================================================
  // Consumption
  // ==========================================================================
  advance_with_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i |-> present_i && step_presented_i && context_code_i)
  else $error("code: contexts advanced without a presented step that takes their chips");

  every_step_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      present_i && step_presented_i && context_code_i |-> advance_i)
  else $error("code: a step took context chips without advancing the contexts");

  advance_by_elements :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i |-> (count_i == step_count_i) && (count_i inside {[1 : 4]}))
  else $error("code: advance by %0d chips for a step of %0d elements", count_i, step_count_i);

  bcast_one_chip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i && bcast_i |-> count_i == 3'd1)
  else $error("code: a broadcast step advanced by %0d chips", count_i);

endmodule
