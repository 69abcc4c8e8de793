// ============================================================================
// mbp_dfe_formal_top.sv  Front-end shared-bank proof harness
// ============================================================================

module mbp_dfe_formal_top
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register bus, of which only the write data reaches the channels
    input logic              reg_req_i,
    input logic              reg_we_i,
    input logic [REG_AW-1:0] reg_addr_i,
    input logic [  XLEN-1:0] reg_wdata_i,

    // Antenna inputs
    input logic [SAMPLE_W-1:0] tdata0_i,
    input logic                tvalid0_i,
    input logic [SAMPLE_W-1:0] tdata1_i,
    input logic                tvalid1_i,

    // Ownership changes
    input logic   [NUM_BANKS-1:0] pending_i,
    input owner_e                 pending_owner_i,

    // Watched output of each channel
    input logic pick0_i,
    input logic pick1_i
);

  mbp_regbus_if regbus ();
  mbp_own_if own ();
  mbp_bank_if port0 ();
  mbp_bank_if port1 ();
  mbp_bank_if port2 ();
  mbp_bank_if port3 ();
  mbp_evt_if evt ();

  assign regbus.req   = reg_req_i;
  assign regbus.we    = reg_we_i;
  assign regbus.host  = 1'b0;
  assign regbus.addr  = reg_addr_i;
  assign regbus.wdata = reg_wdata_i;

  // ==========================================================================
  // Ownership in effect
  // ==========================================================================

  // A change marked pending in one cycle is in effect from the next
  owner_e [NUM_BANKS-1:0] owner_q;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_ni) begin
        owner_q[b] <= OWNER_NONE;
      end else if (pending_i[b]) begin
        owner_q[b] <= pending_owner_i;
      end
    end
  end

  assign own.owner         = owner_q;
  assign own.pending       = pending_i;
  assign own.pending_owner = pending_owner_i;
  assign own.refused       = '0;

  assign port0.rvalid      = 1'b0;
  assign port0.rcount      = '0;
  assign port0.rdata       = '0;
  assign port0.refused     = 1'b0;
  assign port1.rvalid      = 1'b0;
  assign port1.rcount      = '0;
  assign port1.rdata       = '0;
  assign port1.refused     = 1'b0;
  assign port2.rvalid      = 1'b0;
  assign port2.rcount      = '0;
  assign port2.rdata       = '0;
  assign port2.refused     = 1'b0;
  assign port3.rvalid      = 1'b0;
  assign port3.rcount      = '0;
  assign port3.rdata       = '0;
  assign port3.refused     = 1'b0;

  // Bank that channel 0 steps into, which channel 1 must leave alone
  logic [NUM_BANKS-1:0] taken_by_0;

  always_comb begin
    taken_by_0 = '0;
    if (port0.req) begin
      taken_by_0[port0.bank] = 1'b1;
    end
  end

  // ==========================================================================
  // Front end
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic tready0;
  logic tready1;
  logic tready2;
  logic tready3;
  logic overrun0;
  logic overrun1;
  logic overrun2;
  logic overrun3;
  /* verilator lint_on UNUSEDSIGNAL */

  mbp_dfe u_dfe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .regbus              (regbus),
      .own                 (own),
      .port0               (port0),
      .port1               (port1),
      .port2               (port2),
      .port3               (port3),
      .evt                 (evt),
      .s_axis_ant0_tdata_i (tdata0_i),
      .s_axis_ant0_tvalid_i(tvalid0_i),
      .s_axis_ant0_tready_o(tready0),
      .s_axis_ant1_tdata_i (tdata1_i),
      .s_axis_ant1_tvalid_i(tvalid1_i),
      .s_axis_ant1_tready_o(tready1),
      .s_axis_ant2_tdata_i ('0),
      .s_axis_ant2_tvalid_i(1'b0),
      .s_axis_ant2_tready_o(tready2),
      .s_axis_ant3_tdata_i ('0),
      .s_axis_ant3_tvalid_i(1'b0),
      .s_axis_ant3_tready_o(tready3),
      .irq_ovr0_o          (overrun0),
      .irq_ovr1_o          (overrun1),
      .irq_ovr2_o          (overrun2),
      .irq_ovr3_o          (overrun3)
  );

endmodule
