// ============================================================================
// mbp_vseq_cover.sv  Test plan cover points of a sequencer
// ============================================================================

module mbp_vseq_cover
  import mbp_pkg::*;
#(
    parameter bit IS_MAC = 1'b0
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              op_start_i,
    input logic [VLEN_W-1:0] len_i,
    input logic              push_i,
    input logic              fault_now_i,
    input logic              cfg_push_i,
    input logic              cfg_apply_i,
    input logic              running_i,
    input logic              step_i,
    input logic              dump_i,
    input logic              bcast_i
);

  // ==========================================================================
  // Vector lengths
  // ==========================================================================
  cover_len_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) op_start_i && len_i == VLEN_W'(2));

  cover_len_4096 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) op_start_i && len_i == VLEN_W'(4096));

  // ==========================================================================
  // Collisions
  // ==========================================================================
  cover_fault_at_push :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && fault_now_i);

  // A configuration write taken by the queue or applied at its head while
  // an operation presents its steps
  cover_cfg_write_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cfg_push_i || cfg_apply_i) && running_i);

  // ==========================================================================
  // Broadcast correlation
  // ==========================================================================
  if (!IS_MAC) begin : g_alu
    cover_bcast_dump :
    cover property (@(posedge clk_i) disable iff (!rst_ni) step_i && dump_i && bcast_i);
  end

endmodule
