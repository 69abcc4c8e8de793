// ============================================================================
// mbp_ctl_bind.sv  Bind statements of the controller checkers
// ============================================================================

bind mbp_ctl mbp_ctl_chk u_ctl_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .core_in_reset_i (core_in_reset_i),
    .alu_push_i      (alu_vq.push),
    .alu_full_i      (alu_vq.full),
    .alu_faulted_i   (alu_vq.faulted),
    .mac_push_i      (mac_vq.push),
    .mac_full_i      (mac_vq.full),
    .mac_faulted_i   (mac_vq.faulted),
    .redirect_i      (redirect),
    .redirect_pc_i   (redirect_pc),
    .if_valid_i      (if_valid),
    .if_pc_i         (if_pc),
    .ex_valid_i      (ex_valid_q),
    .ex_pc_i         (ex_pc_q),
    .ex_redirect_i   (ex_redirect),
    .mem_valid_i     (mem_valid_q),
    .mem_exception_i (mem_exception_q),
    .mem_trap_i      (mem_trap),
    .wb_valid_i      (wb_valid_q),
    .wb_pc_i         (wb_pc_q),
    .itcm_req_i      (itcm_req),
    .div_start_i     (div_start),
    .div_busy_i      (div_busy),
    .div_last_i      (div_last),
    .regbus_req_i    (regbus.req),
    .regbus_addr_i   (regbus.addr),
    .job_start_i     (job.start),
    .job_take_i      (job_take),
    .wfi_wait_i      (job.wfi_wait),
    .irq_wake_i      (irq_wake),
    .host_tcm_req_i  (host_tcm_req_i),
    .host_tcm_we_i   (host_tcm_we_i),
    .host_tcm_addr_i (host_tcm_addr_i),
    .host_tcm_wstrb_i(host_tcm_wstrb_i)
);

bind mbp_ctl mbp_ctl_trace u_ctl_trace (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wb_valid_i(wb_valid_q),
    .wb_pc_i   (wb_pc_q),
    .wb_instr_i(wb_instr_q),
    .wb_rd_i   (wb_rd_q),
    .wb_we_i   (wb_we_q),
    .wb_data_i (wb_data)
);
