// ============================================================================
// mbp_vseq_props_bind.sv  Binds the vector queue proof properties
// ============================================================================

bind mbp_vseq mbp_vseq_props #(
    .SEQ_W(3)
) u_vseq_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (vq.push),
    .push_seq_i  (vq.instr.pc[2:0]),
    .full_i      (vq.full),
    .level_i     (level_q),
    .head_valid_i(head_valid),
    .head_seq_i  (head.pc[2:0]),
    .push_ok_i   (push_ok),
    .pop_i       (pop),
    .refused_i   (refused_i),
    .faulted_i   (faulted),
    .fault_now_i (fault_now)
);
