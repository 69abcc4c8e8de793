// ============================================================================
// mbp_vseq_formal_bind.sv  Binds the vector queue proof assertions for simulation
// ============================================================================

bind mbp_vseq mbp_vseq_formal_sva u_vseq_formal_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (vq.push),
    .push_pc_i   (vq.instr.pc),
    .full_i      (vq.full),
    .level_i     (level_q),
    .head_valid_i(head_valid),
    .head_pc_i   (head.pc),
    .push_ok_i   (push_ok),
    .pop_i       (pop),
    .refused_i   (refused_i),
    .faulted_i   (faulted),
    .fault_now_i (fault_now)
);
