// ============================================================================
// mbp_alu_cluster.sv  ALU cluster of sequencer, load paths and datapath
// ============================================================================

module mbp_alu_cluster
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mbp_vq_if.seq       vq,
    mbp_bank_if.port    port_a,
    mbp_bank_if.port    port_b,
    mbp_bank_if.port    port_s,
    mbp_code_if.user    code,
    mbp_regbus_if.slave regs,

    output logic irq_fault_o
);

  vstep_t                                        step;
  logic                                          flush;
  logic                                          halt;
  logic                                          refused;
  logic        [      ITCM_AW-1:0]               refused_pc;
  logic                                          reads_left;
  logic        [     ALU_ACCS-1:0]               acc_ovf;
  logic        [     ALU_ACCS-1:0]               acc_ovf_clear;
  logic                                          lane_valid;
  vstep_t                                        lane_step;
  step_codes_t                                   lane_codes;
  logic        [    ALU_LANES-1:0]               lane_mask;
  logic        [    ALU_LANES-1:0][SAMPLE_W-1:0] lane_a;
  logic        [    SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b;
  // Butterfly and cross operands exist only in the MAC load path
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [BFLY_PER_STEP-1:0][SAMPLE_W-1:0] lane_bfly_a;
  logic        [    SUBBLOCKS-1:0][    IQ_W-1:0] lane_cross;
  /* verilator lint_on UNUSEDSIGNAL */
  vstore_t                                       store;

  mbp_vseq #(
      .IS_MAC    (1'b0),
      .STORE_LAT (ALU_STORE_LAT),
      .UPDATE_LAT(ALU_UPDATE_LAT),
      .DUMP_LAT  (ALU_DUMP_LAT),
      .NUM_ACCS  (ALU_ACCS)
  ) u_vseq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vq             (vq),
      .regs           (regs),
      .step_o         (step),
      .flush_o        (flush),
      .halt_o         (halt),
      .refused_i      (refused),
      .refused_pc_i   (refused_pc),
      .reads_left_i   (reads_left),
      .acc_ovf_i      (acc_ovf),
      .acc_ovf_clear_o(acc_ovf_clear),
      .irq_fault_o    (irq_fault_o)
  );

  mbp_vlsu #(
      .LANES(ALU_LANES)
  ) u_vlsu (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_i      (step),
      .flush_i     (flush),
      .halt_i      (halt),
      .port_a      (port_a),
      .port_b      (port_b),
      .port_s      (port_s),
      .code        (code),
      .lane_valid_o(lane_valid),
      .lane_step_o (lane_step),
      .lane_codes_o(lane_codes),
      .lane_mask_o (lane_mask),
      .lane_a_o    (lane_a),
      .lane_b_o    (lane_b),
      .lane_cross_o(lane_cross),
      .twiddle_i   ('0),
      .lane_c_o    (lane_bfly_a),
      .store_i     (store),
      .refused_o   (refused),
      .refused_pc_o(refused_pc),
      .reads_left_o(reads_left)
  );

  mbp_calu #(
      .LANES(ALU_LANES)
  ) u_calu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .halt_i         (halt),
      .lane_valid_i   (lane_valid),
      .lane_step_i    (lane_step),
      .lane_codes_i   (lane_codes),
      .lane_mask_i    (lane_mask),
      .lane_a_i       (lane_a),
      .lane_b_i       (lane_b),
      .store_o        (store),
      .acc_ovf_clear_i(acc_ovf_clear),
      .acc_ovf_o      (acc_ovf)
  );

endmodule
