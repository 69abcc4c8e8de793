// ============================================================================
// mbp_regdec_cover.sv  Test plan cover point of the register bus
// ============================================================================

module mbp_regdec_cover
  import mbp_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              ctl_req_i,
    input logic [REG_AW-1:0] ctl_addr_i,
    input logic              host_req_i,
    input logic [REG_AW-1:0] host_addr_i
);

  // ==========================================================================
  // Both masters on one register
  // ==========================================================================
  cover_host_ctl_same_reg :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_req_i && host_req_i && ctl_addr_i[REG_AW-1:2] == host_addr_i[REG_AW-1:2]);

endmodule
