// ============================================================================
// mbp_dfe.sv  Four-channel antenna front end with DFE page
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
    mbp_bank_if.port    port2,
    mbp_bank_if.port    port3,
    mbp_evt_if.source   evt,

    // Antenna inputs
    input  logic [SAMPLE_W-1:0] s_axis_ant0_tdata_i,
    input  logic                s_axis_ant0_tvalid_i,
    output logic                s_axis_ant0_tready_o,
    input  logic [SAMPLE_W-1:0] s_axis_ant1_tdata_i,
    input  logic                s_axis_ant1_tvalid_i,
    output logic                s_axis_ant1_tready_o,
    input  logic [SAMPLE_W-1:0] s_axis_ant2_tdata_i,
    input  logic                s_axis_ant2_tvalid_i,
    output logic                s_axis_ant2_tready_o,
    input  logic [SAMPLE_W-1:0] s_axis_ant3_tdata_i,
    input  logic                s_axis_ant3_tvalid_i,
    output logic                s_axis_ant3_tready_o,

    // Overrun interrupt sources
    output logic irq_ovr0_o,
    output logic irq_ovr1_o,
    output logic irq_ovr2_o,
    output logic irq_ovr3_o
);

  // ==========================================================================
  // Register page
  // ==========================================================================
  dfe_cfg_t  [NUM_CHANNELS-1:0]                cfg;
  coef_set_t [NUM_CHANNELS-1:0]                coefs;
  logic      [NUM_CHANNELS-1:0]                count_lo_we;
  logic      [NUM_CHANNELS-1:0]                count_hi_we;
  index_t    [NUM_CHANNELS-1:0]                count;
  logic      [NUM_CHANNELS-1:0]                overrun;
  index_t    [NUM_CHANNELS-1:0]                lost_index;
  logic      [NUM_CHANNELS-1:0][RS_WORD_W-1:0] time_int;
  logic      [NUM_CHANNELS-1:0][RS_WORD_W-1:0] time_frac;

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
      .lost_index_i (lost_index),
      .time_int_i   (time_int),
      .time_frac_i  (time_frac)
  );

  // ==========================================================================
  // Shared-bank store order
  // ==========================================================================

  // A request that loses to a lower-numbered channel on the same bank stays
  // in its output FIFO. A lower request on that bank that itself yields does
  // so to a channel that also blocks this one, so the requests are compared
  // directly and no grant ripples from channel to channel. Channels on one
  // bank see the same ownership, so a channel compares the banks of the
  // lower channels' outputs, and the ownership check of its own request
  // stands in for theirs.
  // Read by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CHANNELS-1:0]                request;
  logic [NUM_CHANNELS-1:0][   BANK_W-1:0] request_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CHANNELS-1:0][NUM_BANKS-1:0] candidate_bank;
  logic [NUM_CHANNELS-1:0][NUM_BANKS-1:0] ahead_bank;
  logic [NUM_CHANNELS-1:0]                yield;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ahead_bank[c] = '0;
      for (int ahead = 0; ahead < c; ahead++) begin
        ahead_bank[c] = ahead_bank[c] | candidate_bank[ahead];
      end
      yield[c] = |(ahead_bank[c] & candidate_bank[c]);
    end
  end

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
      .request_o     (request[0]),
      .request_bank_o(request_bank[0]),
      .candidate_bank_o(candidate_bank[0]),
      .yield_i       (yield[0]),
      .stored_o      (evt.stored[0]),
      .stored_index_o(evt.index[0]),
      .next_index_o  (evt.next_index[0]),
      .guard_index_o (evt.guard_index[0]),
      .running_o     (evt.running[0]),
      .overrun_o     (overrun[0]),
      .lost_index_o  (lost_index[0]),
      .time_int_o    (time_int[0]),
      .time_frac_o   (time_frac[0])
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
      .request_o     (request[1]),
      .request_bank_o(request_bank[1]),
      .candidate_bank_o(candidate_bank[1]),
      .yield_i       (yield[1]),
      .stored_o      (evt.stored[1]),
      .stored_index_o(evt.index[1]),
      .next_index_o  (evt.next_index[1]),
      .guard_index_o (evt.guard_index[1]),
      .running_o     (evt.running[1]),
      .overrun_o     (overrun[1]),
      .lost_index_o  (lost_index[1]),
      .time_int_o    (time_int[1]),
      .time_frac_o   (time_frac[1])
  );

  mbp_dfe_chan u_chan2 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg[2]),
      .coefs_i       (coefs[2]),
      .count_lo_we_i (count_lo_we[2]),
      .count_hi_we_i (count_hi_we[2]),
      .count_wdata_i (regbus.wdata),
      .count_o       (count[2]),
      .tdata_i       (s_axis_ant2_tdata_i),
      .tvalid_i      (s_axis_ant2_tvalid_i),
      .tready_o      (s_axis_ant2_tready_o),
      .own           (own),
      .port          (port2),
      .request_o     (request[2]),
      .request_bank_o(request_bank[2]),
      .candidate_bank_o(candidate_bank[2]),
      .yield_i       (yield[2]),
      .stored_o      (evt.stored[2]),
      .stored_index_o(evt.index[2]),
      .next_index_o  (evt.next_index[2]),
      .guard_index_o (evt.guard_index[2]),
      .running_o     (evt.running[2]),
      .overrun_o     (overrun[2]),
      .lost_index_o  (lost_index[2]),
      .time_int_o    (time_int[2]),
      .time_frac_o   (time_frac[2])
  );

  mbp_dfe_chan u_chan3 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg[3]),
      .coefs_i       (coefs[3]),
      .count_lo_we_i (count_lo_we[3]),
      .count_hi_we_i (count_hi_we[3]),
      .count_wdata_i (regbus.wdata),
      .count_o       (count[3]),
      .tdata_i       (s_axis_ant3_tdata_i),
      .tvalid_i      (s_axis_ant3_tvalid_i),
      .tready_o      (s_axis_ant3_tready_o),
      .own           (own),
      .port          (port3),
      .request_o     (request[3]),
      .request_bank_o(request_bank[3]),
      .candidate_bank_o(candidate_bank[3]),
      .yield_i       (yield[3]),
      .stored_o      (evt.stored[3]),
      .stored_index_o(evt.index[3]),
      .next_index_o  (evt.next_index[3]),
      .guard_index_o (evt.guard_index[3]),
      .running_o     (evt.running[3]),
      .overrun_o     (overrun[3]),
      .lost_index_o  (lost_index[3]),
      .time_int_o    (time_int[3]),
      .time_frac_o   (time_frac[3])
  );

  assign irq_ovr0_o = overrun[0];
  assign irq_ovr1_o = overrun[1];
  assign irq_ovr2_o = overrun[2];
  assign irq_ovr3_o = overrun[3];

endmodule
