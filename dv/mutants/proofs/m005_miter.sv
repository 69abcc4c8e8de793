// ============================================================================
// m005_miter.sv  Trigger unit against its M005 mutant
// ============================================================================

module m005_miter
  import mbp_pkg::*;
  import mbp_evt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_i,

    input logic          [NUM_CHANNELS-1:0] stored_i,
    input sample_index_t [NUM_CHANNELS-1:0] sample_index_i,
    input sample_index_t [NUM_CHANNELS-1:0] next_index_i,
    input sample_index_t [NUM_CHANNELS-1:0] guard_index_i,
    input logic          [NUM_CHANNELS-1:0] running_i,

    input sample_index_t [NUM_TRIGGERS-1:0]                trig_index_i,
    input logic          [NUM_TRIGGERS-1:0][CHANNEL_W-1:0] trig_channel_i,
    input logic          [NUM_TRIGGERS-1:0][  ENTRY_W-1:0] trig_entry_i,
    input logic          [     GUARD_W-1:0]                guard_i,

    input logic                    cfg_write_i,
    input logic [      TRIG_W-1:0] cfg_trig_i,
    input logic                    cfg_arm_i,
    input logic [NUM_TRIGGERS-1:0] missed_clear_i,
    input logic [NUM_TRIGGERS-1:0] late_clear_i,
    input logic [NUM_TRIGGERS-1:0] stale_clear_i,

    input logic wfi_wait_i
);

  // ==========================================================================
  // Outputs of one copy
  // ==========================================================================
  typedef struct packed {
    logic [NUM_TRIGGERS-1:0] armed;
    logic [NUM_TRIGGERS-1:0] missed;
    logic [NUM_TRIGGERS-1:0] late;
    logic [NUM_TRIGGERS-1:0] stale;
    logic [TRIG_W-1:0]       job_trig;
    logic [LATE_W-1:0]       job_late;
    logic                    irq_miss;
    logic                    irq_late;
    logic                    irq_stale;
    logic                    start;
    logic [ITCM_AW-1:0]      entry;
    logic                    irq_allow;
  } trig_out_t;

  trig_out_t original;
  trig_out_t mutant;
  logic      reset_n;

  // ==========================================================================
  // Both copies on the same inputs
  // ==========================================================================
  mbp_evt_trig u_original (
      .clk_i         (clk_i),
      .rst_ni        (reset_n),
      .core_rst_i    (core_rst_i),
      .stored_i      (stored_i),
      .sample_index_i(sample_index_i),
      .next_index_i  (next_index_i),
      .guard_index_i (guard_index_i),
      .running_i     (running_i),
      .trig_index_i  (trig_index_i),
      .trig_channel_i(trig_channel_i),
      .trig_entry_i  (trig_entry_i),
      .guard_i       (guard_i),
      .cfg_write_i   (cfg_write_i),
      .cfg_trig_i    (cfg_trig_i),
      .cfg_arm_i     (cfg_arm_i),
      .missed_clear_i(missed_clear_i),
      .late_clear_i  (late_clear_i),
      .stale_clear_i (stale_clear_i),
      .armed_o       (original.armed),
      .missed_o      (original.missed),
      .late_o        (original.late),
      .stale_o       (original.stale),
      .job_trig_o    (original.job_trig),
      .job_late_o    (original.job_late),
      .irq_miss_o    (original.irq_miss),
      .irq_late_o    (original.irq_late),
      .irq_stale_o   (original.irq_stale),
      .wfi_wait_i    (wfi_wait_i),
      .start_o       (original.start),
      .entry_o       (original.entry),
      .irq_allow_o   (original.irq_allow)
  );

  mbp_evt_trig_m005 u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (reset_n),
      .core_rst_i    (core_rst_i),
      .stored_i      (stored_i),
      .sample_index_i(sample_index_i),
      .next_index_i  (next_index_i),
      .guard_index_i (guard_index_i),
      .running_i     (running_i),
      .trig_index_i  (trig_index_i),
      .trig_channel_i(trig_channel_i),
      .trig_entry_i  (trig_entry_i),
      .guard_i       (guard_i),
      .cfg_write_i   (cfg_write_i),
      .cfg_trig_i    (cfg_trig_i),
      .cfg_arm_i     (cfg_arm_i),
      .missed_clear_i(missed_clear_i),
      .late_clear_i  (late_clear_i),
      .stale_clear_i (stale_clear_i),
      .armed_o       (mutant.armed),
      .missed_o      (mutant.missed),
      .late_o        (mutant.late),
      .stale_o       (mutant.stale),
      .job_trig_o    (mutant.job_trig),
      .job_late_o    (mutant.job_late),
      .irq_miss_o    (mutant.irq_miss),
      .irq_late_o    (mutant.irq_late),
      .irq_stale_o   (mutant.irq_stale),
      .wfi_wait_i    (wfi_wait_i),
      .start_o       (mutant.start),
      .entry_o       (mutant.entry),
      .irq_allow_o   (mutant.irq_allow)
  );

  // ==========================================================================
  // Reset first, then equal outputs
  // ==========================================================================
  // Both copies are held in hard reset for the first cycles, which flush the
  // unreset data flops, and are compared from then on.
  localparam int unsigned RESET_CYCLES = 3;

  /* verilator lint_off PROCASSINIT */
  logic [1:0] reset_count_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic       compared;

  assign compared = (reset_count_q == 2'(RESET_CYCLES));
  assign reset_n  = rst_ni && compared;

  always_ff @(posedge clk_i) begin
    if (!compared) reset_count_q <= reset_count_q + 2'd1;
  end

  always_comb begin
    if (compared) assert (original == mutant);
  end

endmodule
