// ============================================================================
// mbp_vseq_cover.sv  Test plan cover points of a sequencer
// ============================================================================

module mbp_vseq_cover
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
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
    input logic              bcast_i,

    // Operation kinds and configuration errors
    input logic             cfg_fault_i,
    input logic  [     6:0] func_i,
    input logic  [XLEN-1:0] operand_i,
    input vcfg_t            cfg_i,
    input logic             last_i,
    input logic             bfly4_i,

    // Demapper steps, and rule 5 alone holding the head behind one
    input logic demap_i,
    input logic held_i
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

  // ==========================================================================
  // Radix-4 butterflies
  // ==========================================================================
  if (IS_MAC) begin : g_mac
    logic         [6:0] previous_q;
    logic               bfly4_last;
    logic               start_ok;
    stream_desc_t       desc_a;
    stream_desc_t       desc_b;
    stream_desc_t       desc_s;
    logic               paired_a;
    logic               paired_b;
    logic               paired_s;
    logic               bfly4_fault;

    assign bfly4_last = step_i && last_i && bfly4_i;
    assign start_ok   = op_start_i && !cfg_fault_i;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) previous_q <= '1;
      else if (start_ok) previous_q <= func_i;
    end

    // BFLY4 started behind each kind of operation
    cover_bfly4_after_cmac :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY4) && previous_q == 7'(MAC_CMAC));

    cover_bfly4_after_cmul :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY4) && previous_q == 7'(MAC_CMUL));

    cover_bfly4_after_mag2 :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY4) && previous_q == 7'(MAC_MAG2));

    cover_bfly4_after_search :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY4) && previous_q == 7'(MAC_SEARCH));

    cover_bfly4_after_bfly :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY4) && previous_q == 7'(MAC_BFLY));

    cover_bfly4_after_copy :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY4) && previous_q == 7'(MAC_COPY));

    cover_bfly4_after_bfly4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY4) && previous_q == 7'(MAC_BFLY4));

    // Each kind started at the first cycle the last group of a BFLY4 allows
    cover_cmac_at_bfly4_end :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_CMAC) && $past(
        bfly4_last, 3
    ));

    cover_cmul_at_bfly4_end :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_CMUL) && $past(
        bfly4_last, 3
    ));

    cover_mag2_at_bfly4_end :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_MAG2) && $past(
        bfly4_last, 3
    ));

    cover_search_at_bfly4_end :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_SEARCH) && $past(
        bfly4_last, 3
    ));

    cover_bfly_at_bfly4_end :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY) && $past(
        bfly4_last, 3
    ));

    cover_copy_at_bfly4_end :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_COPY) && $past(
        bfly4_last, 3
    ));

    cover_bfly4_at_bfly4_end :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        start_ok && func_i == 7'(MAC_BFLY4) && $past(
        bfly4_last, 2
    ));

    // Configuration errors of BFLY4, each alone
    assign desc_a      = make_desc(cfg_i.desc_a0, cfg_i.desc_a1);
    assign desc_b      = make_desc(cfg_i.desc_b0, cfg_i.desc_b1);
    assign desc_s      = make_desc(cfg_i.desc_s0, cfg_i.desc_s1);
    assign paired_a    = desc_a.mode == AMODE_PAIRED;
    assign paired_b    = desc_b.mode == AMODE_PAIRED;
    assign paired_s    = desc_s.mode == AMODE_PAIRED;
    assign bfly4_fault = op_start_i && cfg_fault_i && func_i == 7'(MAC_BFLY4);

    cover_bfly4_err_a_unpaired :
    cover property (@(posedge clk_i) disable iff (!rst_ni) bfly4_fault && !paired_a && paired_b);

    cover_bfly4_err_b_unpaired :
    cover property (@(posedge clk_i) disable iff (!rst_ni) bfly4_fault && paired_a && !paired_b);

    cover_bfly4_err_jump_differs :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        bfly4_fault && paired_a && paired_b && desc_a.span != desc_b.span);

    cover_bfly4_err_jump_range :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        bfly4_fault && paired_a && paired_b && desc_a.span == desc_b.span &&
        (desc_a.span < SPAN_W'(2) || desc_a.span > SPAN_W'(11)));

    cover_bfly4_err_s_rate :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        bfly4_fault && !paired_s && stream_log_rate(
        desc_s
    ) != 2'd2);

    cover_bfly4_err_s_paired :
    cover property (@(posedge clk_i) disable iff (!rst_ni) bfly4_fault && paired_s);

    cover_bfly4_err_odd_len :
    cover property (@(posedge clk_i) disable iff (!rst_ni) bfly4_fault && len_i[0]);

    cover_bfly4_err_stage :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        bfly4_fault && operand_i[VOPND_STAGE_W-1:0] > VOPND_STAGE_W'(8));

    // A paired stream on any other operation
    cover_paired_other_op :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        op_start_i && cfg_fault_i && func_i != 7'(MAC_BFLY4) && paired_a);

    // ========================================================================
    // Demapper
    // ========================================================================
    logic               demap_start;
    logic               demap_fault;
    logic               weight_b;
    logic               amp_zero;
    logic               plain_s;
    logic               unit_s;
    logic               demap_op_q;
    logic [COUNT_W-1:0] demap_slots_q;

    assign demap_start = start_ok && func_i == 7'(MAC_DEMAP);
    assign demap_fault = op_start_i && cfg_fault_i && func_i == 7'(MAC_DEMAP);
    assign weight_b    = !operand_i[VOPND_DEMAP_WCONST];
    assign amp_zero    = cfg_i.demap_scale[DEMAP_AMP_W-1:0] == '0;
    assign plain_s     = desc_s.mode == AMODE_LINEAR || desc_s.mode == AMODE_CIRC;
    assign unit_s      = desc_s.stride == STRIDE_W'(1);

    // Steps still to come, or S slots after this cycle
    always_ff @(posedge clk_i) begin
      if (!rst_ni || fault_now_i) begin
        demap_op_q    <= 1'b0;
        demap_slots_q <= '0;
      end else begin
        if (op_start_i) demap_op_q <= demap_start;
        if (step_i && demap_i) begin
          demap_slots_q <= COUNT_W'(MAC_DEMAP_STORE_LAT - 1);
        end else if (demap_slots_q != '0) begin
          demap_slots_q <= demap_slots_q - COUNT_W'(1);
        end
      end
    end

    // Each weight source started
    cover_demap_weight_b :
    cover property (@(posedge clk_i) disable iff (!rst_ni) demap_start && weight_b);

    cover_demap_weight_const :
    cover property (@(posedge clk_i) disable iff (!rst_ni) demap_start && !weight_b);

    // A constant weight leaves a paired B stream unchecked
    cover_demap_const_b_paired :
    cover property (@(posedge clk_i) disable iff (!rst_ni) demap_start && !weight_b && paired_b);

    // Configuration errors of DEMAP, each alone
    cover_demap_err_amp_zero :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        demap_fault && amp_zero && plain_s && unit_s && !paired_a && !(weight_b && paired_b));

    cover_demap_err_s_mode :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        demap_fault && !amp_zero && !plain_s && !paired_a && !(weight_b && paired_b));

    cover_demap_err_s_stride :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        demap_fault && !amp_zero && plain_s && !unit_s && !paired_a && !(weight_b && paired_b));

    cover_demap_err_a_paired :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        demap_fault && !amp_zero && plain_s && unit_s && paired_a && !(weight_b && paired_b));

    cover_demap_err_b_paired :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        demap_fault && !amp_zero && plain_s && unit_s && !paired_a && weight_b && paired_b);

    // A fault cuts a DEMAP with steps or S slots outstanding
    cover_demap_fault_cut :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        fault_now_i && ((running_i && demap_op_q) || demap_slots_q != '0));

    // Rule 5 alone holds an operation behind an unretired DEMAP
    cover_demap_hold :
    cover property (@(posedge clk_i) disable iff (!rst_ni) held_i);
  end

endmodule
