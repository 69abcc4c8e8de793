// ============================================================================
// mbp_mac_bind.sv  Checkers of the MAC datapath
// ============================================================================

bind mbp_cmac mbp_cmac_chk u_cmac_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .element_valid_i(element_store.valid),
    .dump_valid_i(dump_store.valid),
    .dump_count_i(dump_store.count),
    .element_count_i(element_store.count),
    .element_bfly_i(kind_3_q == mbp_cmac_pkg::MAC_KIND_BFLY),
    .quad_valid_i(quad_store.valid),
    .quad_count_i(quad_store.count),
    .lane_valid_i(lane_valid_i),
    .lane_mask_i(lane_mask_i),
    .load_1_i({
      g_lane[3].u_lane.load_1_i,
      g_lane[2].u_lane.load_1_i,
      g_lane[1].u_lane.load_1_i,
      g_lane[0].u_lane.load_1_i
    }),
    .active_0_i(active_0),
    .acc_enable_i(acc_enable_q),
    .active_1_i(active_1_q),
    .bfly_0_i(ctl_0.kind == mbp_cmac_pkg::MAC_KIND_BFLY),
    .twiddle_ready_i(twiddle_load),
    .quad_0_i(ctl_0.kind == mbp_cmac_pkg::MAC_KIND_BFLY4),
    .quad_twiddle_ready_i(quad_twiddle_load),
    .acc_ovf_i(acc_ovf_o),
    .acc_ovf_clear_i(acc_ovf_clear_i),
    .push_i(push),
    .search_last_i(u_search.cand_last_q),
    .push_allow_i(push_allow),
    .pop_i(u_fifo.pop),
    .push_ok_i(u_fifo.push_ok),
    .dropped_i(u_fifo.dropped_o),
    .level_i(u_fifo.level_q),
    .overflow_i(u_fifo.overflow_q),
    .overflow_clear_i(u_fifo.overflow_clear)
);

bind mbp_cmac_lane mbp_cmac_lane_chk u_lane_chk (
    .clk_i       (clk_i),
    .load_1_i    (load_1_i),
    .load_2_i    (load_2_i),
    .load_3_i    (load_3_i),
    .acc_enable_i(acc_enable_i),
    .acc_clear_i (acc_clear_i),
    .a_1_i       (a_1_q),
    .prod_rr_i   (prod_rr_q),
    .value_re_i  (value_re_q),
    .value_im_i  (value_im_q),
    .out_re_i    (out_re_q),
    .acc_re_i    (acc_re_q),
    .acc_im_i    (acc_im_q)
);

bind mbp_cmac mbp_cmac_cover u_cmac_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .element_i     (element_store.valid),
    .bfly_i        (kind_3_q == mbp_cmac_pkg::MAC_KIND_BFLY),
    .quad_i        (quad_store.valid),
    .quad_conj_i   (valid_3_q && (kind_3_q == mbp_cmac_pkg::MAC_KIND_BFLY4) && conj_3_q),
    .quad_lane_i   (lane_valid_i && (ctl_0.kind == mbp_cmac_pkg::MAC_KIND_BFLY4)),
    .push_i        (u_fifo.push_i),
    .full_i        (u_fifo.full)
);
