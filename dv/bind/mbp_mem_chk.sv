// ============================================================================
// mbp_mem_chk.sv  Bank step and sub-block checks
// ============================================================================

module mbp_mem_chk
  import mbp_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        req_i,
    input logic                                        open_i,
    input logic                                        write_i,
    input stream_desc_t                                desc_i,
    input logic         [          2:0]                count_i,
    input amode_e                                      mode_q,
    input logic         [SUBBLOCKS-1:0][SUBBLOCKS-1:0] hit,
    input logic         [SUBBLOCKS-1:0]                sub_ce,
    input logic                                        rvalid_o,
    input logic         [          2:0]                rcount_o
);

  amode_e mode;

  assign mode = open_i ? desc_i.mode : mode_q;

  // ==========================================================================
  // Steps
  // ==========================================================================
  req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i))
  else mbp_tb_pkg::note_error($sformatf("%m: step request unknown"));

  step_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown(
      {open_i, write_i, count_i}
  ))
  else mbp_tb_pkg::note_error($sformatf("%m: step control unknown"));

  step_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> count_i inside {[3'd1 : 3'd4]})
  else mbp_tb_pkg::note_error($sformatf("%m: step of %0d elements", count_i));

  open_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && open_i |-> desc_i.mode != AMODE_RSVD)
  else mbp_tb_pkg::note_error($sformatf("%m: stream opened in the reserved mode"));

  bitrev_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && mode == AMODE_BITREV |-> count_i == 3'd1)
  else mbp_tb_pkg::note_error($sformatf("%m: bit-reversed step of %0d elements", count_i));

  // ==========================================================================
  // Sub-blocks
  // ==========================================================================
  for (genvar j = 0; j < SUBBLOCKS; j++) begin : g_sub
    distinct_subblocks :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit[j]))
    else mbp_tb_pkg::note_error($sformatf("%m: two elements of one step in sub-block %0d", j));

    access_with_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sub_ce[j] |-> req_i)
    else mbp_tb_pkg::note_error($sformatf("%m: sub-block %0d accessed without a step", j));
  end

  // ==========================================================================
  // Read return
  // ==========================================================================
  read_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i && !write_i |=> rvalid_o && rcount_o == $past(
      count_i
  ))
  else mbp_tb_pkg::note_error($sformatf("%m: read step did not return"));

  no_stray_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_o |-> $past(req_i && !write_i))
  else mbp_tb_pkg::note_error($sformatf("%m: read data without a read step"));

endmodule
