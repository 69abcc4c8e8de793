// ============================================================================
// mbp_vlsu_bind.sv  Checker of the cluster load and store paths
// ============================================================================

bind mbp_vlsu mbp_vlsu_chk #(
    .LANES       (LANES),
    .MAC_OPERANDS(MAC_OPERANDS)
) u_vlsu_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .step_valid_i(step_i.valid),
    .a_req_i     (port_a.req),
    .a_open_i    (port_a.open),
    .a_desc_i    (port_a.desc),
    .a_count_i   (port_a.count),
    .a_refused_i (port_a.refused),
    .a_rvalid_i  (port_a.rvalid),
    .b_rvalid_i  (port_b.rvalid),
    .b_rcount_i  (port_b.rcount),
    .b_req_i     (port_b.req),
    .b_open_i    (port_b.open),
    .b_desc_i    (port_b.desc),
    .b_count_i   (port_b.count),
    .s_req_i     (port_s.req),
    .s_open_i    (port_s.open),
    .s_desc_i    (port_s.desc),
    .s_count_i   (port_s.count),
    .capture_i   (capture),
    .lane_a_i    (lane_a_o),
    .lane_b_i    (lane_b_o),
    .lane_c_i    (lane_c_o),
    .lane_valid_i(lane_valid_o),
    .lane_step_i (lane_step_o),
    .lane_mask_i (lane_mask_o),
    .a_rdata_i   (port_a.rdata),
    .b_rdata_i   (port_b.rdata),
    .twiddle_i   (twiddle_i),
    .quad_cap_i  (quad_capture),
    .quad_index_i(step_3_q.index),
    .quad_first_i(quad_first),
    .quad_second_i(quad_second_q)
);
