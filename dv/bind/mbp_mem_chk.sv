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
    input logic         [SUBBLOCKS-1:0][ OFFSET_W-1:0] offset_i,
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

  bitrev_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && mode == AMODE_BITREV |-> count_i == 3'd1)
  else mbp_tb_pkg::note_error($sformatf("%m: bit-reversed step of %0d elements", count_i));

  // ==========================================================================
  // Paired streams
  // ==========================================================================

  // Element n sits at o + 2 floor(n / 4) + J (floor(n / 2) mod 2) + n mod 2
  int unsigned paired_origin;
  int unsigned paired_jump;
  int unsigned paired_index;
  int unsigned index_base;
  logic        paired_ok;

  assign index_base = open_i ? 0 : paired_index;

  always_comb begin
    paired_ok = 1'b1;
    for (int unsigned k = 0; k < 2; k++) begin
      int unsigned n;
      int unsigned origin;
      int unsigned jump;
      n      = index_base + k;
      origin = open_i ? int'(desc_i.offset) : paired_origin;
      jump   = open_i ? 1 << desc_i.span : paired_jump;
      if (k < int'(count_i) &&
          int'(offset_i[k]) != (origin + 2 * (n / 4) + jump * ((n / 2) % 2) + n % 2) % BANK_SAMPLES) begin
        paired_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      paired_origin <= 0;
      paired_jump   <= 0;
      paired_index  <= 0;
    end else if (req_i) begin
      paired_index <= index_base + int'(count_i);
      if (open_i) begin
        paired_origin <= int'(desc_i.offset);
        paired_jump   <= 1 << desc_i.span;
      end
    end
  end

  paired_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && mode == AMODE_PAIRED |-> count_i <= 3'd2)
  else mbp_tb_pkg::note_error($sformatf("%m: paired step of %0d elements", count_i));

  paired_offsets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && mode == AMODE_PAIRED |-> paired_ok)
  else mbp_tb_pkg::note_error($sformatf("%m: paired step off its runs"));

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
  // A read step in a hard reset cycle makes no access and returns nothing
  read_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && req_i && !write_i |=> rvalid_o && rcount_o == $past(
      count_i
  ))
  else mbp_tb_pkg::note_error($sformatf("%m: read step did not return"));

  no_stray_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_o |-> $past(
      rst_ni && req_i && !write_i
  ))
  else mbp_tb_pkg::note_error($sformatf("%m: read data without a read step"));

endmodule
