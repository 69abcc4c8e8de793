// ============================================================================
// mbp_vseq_formal_top.sv  ALU sequencer proof harness
// ============================================================================

module mbp_vseq_formal_top
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Vector queue
    input logic    push_i,
    input vinstr_t instr_i,

    // Register bus
    input logic              reg_req_i,
    input logic              reg_we_i,
    input logic              reg_host_i,
    input logic [REG_AW-1:0] reg_addr_i,
    input logic [  XLEN-1:0] reg_wdata_i,

    // Datapath status
    input logic                refused_i,
    input logic [ ITCM_AW-1:0] refused_pc_i,
    input logic                reads_left_i,
    input logic [ALU_ACCS-1:0] acc_ovf_i
);

  mbp_vq_if vq ();
  mbp_regbus_if regs ();

  assign vq.push    = push_i;
  assign vq.instr   = instr_i;
  assign regs.req   = reg_req_i;
  assign regs.we    = reg_we_i;
  assign regs.host  = reg_host_i;
  assign regs.addr  = reg_addr_i;
  assign regs.wdata = reg_wdata_i;

  /* verilator lint_off UNUSEDSIGNAL */
  vstep_t                step;
  logic                  flush;
  logic                  halt;
  logic   [ALU_ACCS-1:0] acc_ovf_clear;
  logic                  irq_fault;
  /* verilator lint_on UNUSEDSIGNAL */

  mbp_vseq u_vseq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vq             (vq),
      .regs           (regs),
      .step_o         (step),
      .flush_o        (flush),
      .halt_o         (halt),
      .refused_i      (refused_i),
      .refused_pc_i   (refused_pc_i),
      .reads_left_i   (reads_left_i),
      .acc_ovf_i      (acc_ovf_i),
      .acc_ovf_clear_o(acc_ovf_clear),
      .irq_fault_o    (irq_fault)
  );

endmodule
