// ============================================================================
// mbp_regdec_cover.sv  Test plan cover point of the register bus
// ============================================================================

module mbp_regdec_cover
  import mbp_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              ctl_req_i,
    input logic              ctl_we_i,
    input logic [REG_AW-1:0] ctl_addr_i,
    input logic [  XLEN-1:0] ctl_wdata_i,
    input logic              host_req_i,
    input logic              host_we_i,
    input logic [REG_AW-1:0] host_addr_i,
    input logic [  XLEN-1:0] host_wdata_i
);

  localparam logic [REG_AW-1:0] OWN_CMD_ADDR = {PAGE_XBAR, XBAR_OWN_CMD};

  logic              ctl_command;
  logic              host_command;
  logic [BANK_W-1:0] ctl_bank;
  logic [BANK_W-1:0] host_bank;

  assign ctl_command  = ctl_req_i && ctl_we_i && ctl_addr_i == OWN_CMD_ADDR;
  assign host_command = host_req_i && host_we_i && host_addr_i == OWN_CMD_ADDR;
  assign ctl_bank     = ctl_wdata_i[OWN_CMD_BANK_LSB+:BANK_W];
  assign host_bank    = host_wdata_i[OWN_CMD_BANK_LSB+:BANK_W];

  // ==========================================================================
  // Both masters on one register
  // ==========================================================================
  cover_host_ctl_same_reg :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_req_i && host_req_i && ctl_addr_i[REG_AW-1:2] == host_addr_i[REG_AW-1:2]);

  // ==========================================================================
  // Both masters with an ownership command
  // ==========================================================================
  cover_own_ctl_host :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_command && host_command && ctl_bank == host_bank);

endmodule
