// ============================================================================
// mbp_calu_chk.sv  Dump, store and overflow flag assertions
// ============================================================================

module mbp_calu_chk
  import mbp_pkg::*;
#(
    parameter int unsigned ROUND_W = 2 * (ALU_ACC_W + 3)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                element_valid_i,
    input logic                dump_valid_i,
    input logic [         2:0] dump_count_i,
    input logic [         1:0] dump_log_c_i,
    input logic                dump_write_i,
    input logic                drain_i,
    input logic [         4:0] drain_left_i,
    input logic [ALU_ACCS-1:0] acc_ovf_i,
    input logic [ALU_ACCS-1:0] acc_ovf_clear_i,

    // Rounding lanes, lane 0 in the low bits
    input logic [SUBBLOCKS-1:0][ROUND_W-1:0] round_lanes_i,
    input logic [          2:0]              round_count_i
);

  // ==========================================================================
  // Store stream
  // ==========================================================================
  one_store_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(element_valid_i && dump_valid_i))
  else $error("calu: element results and dump results in one cycle");

  dump_within_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_valid_i |-> dump_count_i == (3'd1 << dump_log_c_i))
  else
    $error(
        "calu: %0d dump results in one cycle against a port rate of %0d",
        dump_count_i,
        1 << dump_log_c_i
    );

  // A new dump may land only while the previous one reads its last group
  buffer_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_write_i && drain_i |-> drain_left_i == 5'd1)
  else $error("calu: dump buffer written with %0d groups still unread", drain_left_i);

  // A dump of fewer results than lanes leaves the upper rounding lanes alone
  for (genvar i = 0; i < SUBBLOCKS; i++) begin : g_round
    round_lane_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
        round_lanes_i[i]
    ) |-> 32'(round_count_i) > i)
    else $error("calu: rounding lane %0d changed for a dump of %0d results", i, round_count_i);
  end

  // ==========================================================================
  // Overflow flags
  // ==========================================================================
  for (genvar j = 0; j < ALU_ACCS; j++) begin : g_flag
    flag_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acc_ovf_i[j] && !acc_ovf_clear_i[j] |=> acc_ovf_i[j])
    else $error("calu: overflow flag %0d dropped without a clear", j);
  end

endmodule
