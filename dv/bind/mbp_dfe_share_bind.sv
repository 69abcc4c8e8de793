// ============================================================================
// mbp_dfe_share_bind.sv  Binds the shared-bank assertions and cover points
// ============================================================================

bind mbp_dfe mbp_dfe_share_sva u_dfe_share_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .request_i     (request),
    .request_bank_i(request_bank),
    .req_i         ({port3.req, port2.req, port1.req, port0.req}),
    .bank_i        ({port3.bank, port2.bank, port1.bank, port0.bank})
);

bind mbp_dfe mbp_dfe_group_cover u_dfe_group_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .reg_req_i(regbus.req),
    .reg_we_i(regbus.we),
    .reg_err_i(regbus.err),
    .reg_addr_i(regbus.addr),
    .reg_wdata_i(regbus.wdata),
    .cfg_i(cfg),
    .candidate_i({
      u_chan3.candidate_valid,
      u_chan2.candidate_valid,
      u_chan1.candidate_valid,
      u_chan0.candidate_valid
    }),
    .fe_holds_i({u_chan3.fe_holds, u_chan2.fe_holds, u_chan1.fe_holds, u_chan0.fe_holds}),
    .request_i(request),
    .request_bank_i(request_bank),
    .yield_i(yield),
    .rs_in_valid_i({
      u_chan3.u_resamp.in_valid_i,
      u_chan2.u_resamp.in_valid_i,
      u_chan1.u_resamp.in_valid_i,
      u_chan0.u_resamp.in_valid_i
    }),
    .rs_start_i({
      u_chan3.u_resamp.start_o,
      u_chan2.u_resamp.start_o,
      u_chan1.u_resamp.start_o,
      u_chan0.u_resamp.start_o
    })
);
