// ============================================================================
// mbp_dfe.sv  Two-channel antenna front end with DFE page
// ============================================================================

module mbp_dfe
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mbp_regbus_if.slave regbus,
    mbp_own_if.user     own,
    mbp_bank_if.port    port0,
    mbp_bank_if.port    port1,
    mbp_evt_if.source   evt,

    // Antenna inputs
    input  logic [SAMPLE_W-1:0] s_axis_ant0_tdata_i,
    input  logic                s_axis_ant0_tvalid_i,
    output logic                s_axis_ant0_tready_o,
    input  logic [SAMPLE_W-1:0] s_axis_ant1_tdata_i,
    input  logic                s_axis_ant1_tvalid_i,
    output logic                s_axis_ant1_tready_o,

    // Overrun interrupt sources
    output logic irq_ovr0_o,
    output logic irq_ovr1_o
);

  // ==========================================================================
  // Register page
  // ==========================================================================
  dfe_cfg_t  [NUM_CHANNELS-1:0] cfg;
  coef_set_t [NUM_CHANNELS-1:0] coefs;
  logic      [NUM_CHANNELS-1:0] count_lo_we;
  logic      [NUM_CHANNELS-1:0] count_hi_we;
  index_t    [NUM_CHANNELS-1:0] count;
  logic      [NUM_CHANNELS-1:0] overrun;
  index_t    [NUM_CHANNELS-1:0] lost_index;

  mbp_dfe_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .regbus       (regbus),
      .cfg_o        (cfg),
      .coefs_o      (coefs),
      .count_lo_we_o(count_lo_we),
      .count_hi_we_o(count_hi_we),
      .count_i      (count),
      .overrun_i    (overrun),
      .lost_index_i (lost_index)
  );

  // ==========================================================================
  // Channels
  // ==========================================================================
  mbp_dfe_chan u_chan0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg[0]),
      .coefs_i       (coefs[0]),
      .count_lo_we_i (count_lo_we[0]),
      .count_hi_we_i (count_hi_we[0]),
      .count_wdata_i (regbus.wdata),
      .count_o       (count[0]),
      .tdata_i       (s_axis_ant0_tdata_i),
      .tvalid_i      (s_axis_ant0_tvalid_i),
      .tready_o      (s_axis_ant0_tready_o),
      .own           (own),
      .port          (port0),
      .stored_o      (evt.stored[0]),
      .stored_index_o(evt.index[0]),
      .next_index_o  (evt.next_index[0]),
      .running_o     (evt.running[0]),
      .overrun_o     (overrun[0]),
      .lost_index_o  (lost_index[0])
  );

  mbp_dfe_chan u_chan1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg[1]),
      .coefs_i       (coefs[1]),
      .count_lo_we_i (count_lo_we[1]),
      .count_hi_we_i (count_hi_we[1]),
      .count_wdata_i (regbus.wdata),
      .count_o       (count[1]),
      .tdata_i       (s_axis_ant1_tdata_i),
      .tvalid_i      (s_axis_ant1_tvalid_i),
      .tready_o      (s_axis_ant1_tready_o),
      .own           (own),
      .port          (port1),
      .stored_o      (evt.stored[1]),
      .stored_index_o(evt.index[1]),
      .next_index_o  (evt.next_index[1]),
      .running_o     (evt.running[1]),
      .overrun_o     (overrun[1]),
      .lost_index_o  (lost_index[1])
  );

  assign irq_ovr0_o = overrun[0];
  assign irq_ovr1_o = overrun[1];

endmodule
