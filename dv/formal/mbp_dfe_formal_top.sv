// ============================================================================
// mbp_dfe_formal_top.sv  Front-end channel proof harness
// ============================================================================

module mbp_dfe_formal_top
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration and counter preset
    input dfe_cfg_t             cfg_i,
    input coef_set_t            coefs_i,
    input logic                 count_lo_we_i,
    input logic                 count_hi_we_i,
    input logic      [XLEN-1:0] count_wdata_i,

    // Antenna input
    input logic [SAMPLE_W-1:0] tdata_i,
    input logic                tvalid_i,

    // Ownership changes
    input logic   [NUM_BANKS-1:0] pending_i,
    input owner_e                 pending_owner_i,

    // Watched output
    input logic pick_i
);

  mbp_own_if own ();
  mbp_bank_if port ();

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
  assign port.rvalid       = 1'b0;
  assign port.rcount       = '0;
  assign port.rdata        = '0;
  assign port.refused      = 1'b0;

  // ==========================================================================
  // Channel
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  index_t count;
  logic   tready;
  logic   stored;
  index_t stored_index;
  index_t next_index;
  logic   running;
  logic   overrun;
  index_t lost_index;
  /* verilator lint_on UNUSEDSIGNAL */

  mbp_dfe_chan u_chan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .coefs_i       (coefs_i),
      .count_lo_we_i (count_lo_we_i),
      .count_hi_we_i (count_hi_we_i),
      .count_wdata_i (count_wdata_i),
      .count_o       (count),
      .tdata_i       (tdata_i),
      .tvalid_i      (tvalid_i),
      .tready_o      (tready),
      .own           (own),
      .port          (port),
      .stored_o      (stored),
      .stored_index_o(stored_index),
      .next_index_o  (next_index),
      .running_o     (running),
      .overrun_o     (overrun),
      .lost_index_o  (lost_index)
  );

endmodule
