// ============================================================================
// mbp_alu_bind.sv  Checkers and retire log of the ALU cluster
// ============================================================================

bind mbp_vseq mbp_vseq_chk #(
    .IS_MAC(IS_MAC)
) u_vseq_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .level_i           (level_q),
    .push_i            (vq.push),
    .push_ok_i         (push_ok),
    .pop_i             (pop),
    .started_i         (vq.started),
    .faulted_i         (faulted),
    .fault_now_i       (fault_now),
    .clear_i           (clear_write),
    .reads_left_i      (reads_left_i),
    .decide_i          (decide),
    .op_start_i        (op_start),
    .sched_active_i    (sched_active),
    .log_k_i           (log_k_cur),
    .retire_store_i    (retire_store),
    .retire_update_i   (retire_update),
    .halt_i            (halt_o),
    .cfg_fault_i       (cfg_fault),
    .head_pc_i         (head.pc),
    .head_bfly4_i      (head_info.bfly4),
    .head_use_s_i      (head_info.use_s),
    .head_first_store_i(head_info.first_store),
    .step_last_i       (step_last),
    .step_bfly4_i      (step_bfly4),
    .step_count_i      (step_o.count),
    .step_index_i      (step_o.index),
    .retire_store_pc_i (retire_store_pc),
    .retire_update_pc_i(retire_update_pc),
    .head_demap_i      (head_info.demap),
    .step_demap_i      (step_demap),
    .step_operand_i    (step_o.operand[2:0])
);

bind mbp_vseq mbp_vseq_retire #(
    .IS_MAC(IS_MAC)
) u_vseq_retire (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .retire_store_i    (retire_store),
    .retire_store_pc_i (retire_store_pc),
    .retire_update_i   (retire_update),
    .retire_update_pc_i(retire_update_pc)
);

bind mbp_calu mbp_calu_chk u_calu_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .element_valid_i(element_store.valid),
    .dump_valid_i(dump_store.valid),
    .dump_count_i(dump_store.count),
    .dump_log_c_i(round_step_q.log_c),
    .dump_write_i(dump_q),
    .drain_i(drain_q),
    .drain_left_i(drain_left_q),
    .acc_ovf_i(acc_ovf_o),
    .acc_ovf_clear_i(acc_ovf_clear_i),
    .round_lanes_i({
      round_re_q[3],
      round_up_re_q[3],
      round_im_q[3],
      round_up_im_q[3],
      round_re_q[2],
      round_up_re_q[2],
      round_im_q[2],
      round_up_im_q[2],
      round_re_q[1],
      round_up_re_q[1],
      round_im_q[1],
      round_up_im_q[1],
      round_re_q[0],
      round_up_re_q[0],
      round_im_q[0],
      round_up_im_q[0]
    }),
    .round_count_i(round_count_q)
);

bind mbp_vseq mbp_vseq_cover #(
    .IS_MAC(IS_MAC)
) u_vseq_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .op_start_i (op_start),
    .len_i      (head.len),
    .push_i     (vq.push),
    .fault_now_i(fault_now),
    .cfg_push_i (push_ok && vq.instr.vclass == mbp_pkg::VCLASS_CFG),
    .cfg_apply_i(cfg_start),
    .running_i  (sched_active),
    .step_i     (decide),
    .dump_i     (step_dump),
    .bcast_i    (bcast_cur),
    .cfg_fault_i(cfg_fault),
    .func_i     (head.func),
    .operand_i  (head.operand),
    .cfg_i      (cfg_q),
    .last_i     (step_last),
    .bfly4_i    (step_bfly4),
    .demap_i    (step_demap),
    .held_i     (demap_held)
);
