// ============================================================================
// mbp_mac_cluster.sv  MAC cluster of sequencer, load paths and datapath
// ============================================================================

module mbp_mac_cluster
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
#(
    parameter bit HAS_BUTTERFLY = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    mbp_vq_if.seq       vq,
    mbp_bank_if.port    port_a,
    mbp_bank_if.port    port_b,
    mbp_bank_if.port    port_s,
    mbp_regbus_if.slave regs,

    output logic irq_fault_o,
    output logic irq_fifo_o
);

  vstep_t                                        step;
  logic                                          flush;
  logic                                          halt;
  logic                                          refused;
  logic        [      ITCM_AW-1:0]               refused_pc;
  logic                                          reads_left;
  logic        [    MAC_LANES-1:0]               acc_ovf;
  logic        [    MAC_LANES-1:0]               acc_ovf_clear;
  logic                                          lane_valid;
  vstep_t                                        lane_step;
  // MAC operations take no codes
  /* verilator lint_off UNUSEDSIGNAL */
  step_codes_t                                   lane_codes;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    MAC_LANES-1:0]               lane_mask;
  logic        [    MAC_LANES-1:0][SAMPLE_W-1:0] lane_a;
  logic        [    SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b;
  logic        [    SUBBLOCKS-1:0][    IQ_W-1:0] lane_cross;
  logic        [BFLY_PER_STEP-1:0][SAMPLE_W-1:0] lane_bfly_a;
  vstore_t                                       store;

  // ==========================================================================
  // Register page, shared by the sequencer and the result FIFO
  // ==========================================================================
  mbp_regbus_if seq_regs ();

  logic               fifo_hit;
  logic [   XLEN-1:0] fifo_rdata;
  logic [PAGE_AW-1:0] reg_offset;

  // Each side's read data is zero unless it answered the read
  assign reg_offset     = regs.addr[PAGE_AW-1:0];
  assign seq_regs.req   = regs.req && !fifo_hit;
  assign seq_regs.we    = regs.we;
  assign seq_regs.host  = regs.host;
  assign seq_regs.addr  = regs.addr;
  assign seq_regs.wdata = regs.wdata;
  assign regs.err       = seq_regs.err;
  assign regs.rdata     = seq_regs.rdata | fifo_rdata;

  // ==========================================================================
  // Sequencer, load paths and datapath
  // ==========================================================================
  mbp_code_if no_code ();

  assign no_code.present = 1'b0;
  assign no_code.chip    = '0;

  // W(k), W(2k) and W(3k) of a radix-4 butterfly
  logic [mbp_cmac_pkg::TWIDDLE_READS-1:0][SAMPLE_W-1:0] twiddle;

  mbp_vseq #(
      .IS_MAC    (1'b1),
      .STORE_LAT (MAC_STORE_LAT),
      .UPDATE_LAT(MAC_UPDATE_LAT),
      .DUMP_LAT  (MAC_DUMP_LAT),
      .NUM_ACCS  (MAC_LANES)
  ) u_vseq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vq             (vq),
      .regs           (seq_regs),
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
      .LANES       (MAC_LANES),
      .MAC_OPERANDS(1'b1),
      .HAS_BFLY4   (HAS_BUTTERFLY)
  ) u_vlsu (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_i      (step),
      .flush_i     (flush),
      .halt_i      (halt),
      .port_a      (port_a),
      .port_b      (port_b),
      .port_s      (port_s),
      .code        (no_code),
      .lane_valid_o(lane_valid),
      .lane_step_o (lane_step),
      .lane_codes_o(lane_codes),
      .lane_mask_o (lane_mask),
      .lane_a_o    (lane_a),
      .lane_b_o    (lane_b),
      .lane_cross_o(lane_cross),
      .twiddle_i   (twiddle),
      .lane_c_o    (lane_bfly_a),
      .store_i     (store),
      .refused_o   (refused),
      .refused_pc_o(refused_pc),
      .reads_left_o(reads_left)
  );

  mbp_cmac #(
      .HAS_BUTTERFLY(HAS_BUTTERFLY)
  ) u_cmac (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .step_i         (step),
      .lane_valid_i   (lane_valid),
      .lane_step_i    (lane_step),
      .lane_mask_i    (lane_mask),
      .lane_a_i       (lane_a),
      .lane_b_i       (lane_b),
      .lane_cross_i   (lane_cross),
      .lane_bfly_a_i  (lane_bfly_a),
      .twiddle_o      (twiddle),
      .store_o        (store),
      .acc_ovf_clear_i(acc_ovf_clear),
      .acc_ovf_o      (acc_ovf),
      .fifo_req_i     (regs.req),
      .fifo_we_i      (regs.we),
      .fifo_offset_i  (reg_offset),
      .fifo_wdata_i   (regs.wdata),
      .fifo_hit_o     (fifo_hit),
      .fifo_rdata_o   (fifo_rdata),
      .irq_fifo_o     (irq_fifo_o)
  );

endmodule
