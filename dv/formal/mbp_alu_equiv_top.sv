// ============================================================================
// mbp_alu_equiv_top.sv  ALU cluster with flat ports for equivalence
// ============================================================================

module mbp_alu_equiv_top
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Vector queue
    input  logic    vq_push_i,
    input  vinstr_t vq_instr_i,
    output logic    vq_full_o,
    output logic    vq_faulted_o,
    output logic    vq_started_o,
    output logic    vq_dropped_o,

    // Bank ports A, B and S
    output logic         [2:0]                              port_req_o,
    output logic         [2:0]                              port_open_o,
    output logic         [2:0]                              port_write_o,
    output logic         [2:0][   BANK_W-1:0]               port_bank_o,
    output stream_desc_t [2:0]                              port_desc_o,
    output logic         [2:0][          2:0]               port_count_o,
    output logic         [2:0][SUBBLOCKS-1:0][SAMPLE_W-1:0] port_wdata_o,
    input  logic         [2:0]                              port_rvalid_i,
    input  logic         [2:0][          2:0]               port_rcount_i,
    input  logic         [2:0][SUBBLOCKS-1:0][SAMPLE_W-1:0] port_rdata_i,
    input  logic         [2:0]                              port_refused_i,

    // Code feed
    input  code_t [NUM_CTX-1:0][CHIPS_PER_STEP-1:0] code_chip_i,
    input  logic                                    code_present_i,
    output logic                                    code_advance_o,
    output logic  [        2:0]                     code_count_o,

    // Register bus
    input  logic              reg_req_i,
    input  logic              reg_we_i,
    input  logic              reg_host_i,
    input  logic [REG_AW-1:0] reg_addr_i,
    input  logic [  XLEN-1:0] reg_wdata_i,
    output logic [  XLEN-1:0] reg_rdata_o,
    output logic              reg_err_o,

    output logic irq_fault_o
);

  // Reset in the first cycle
  // Both copies start with every register at zero, and the reset of the
  // first cycle then brings the reset state whatever rst_ni holds.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assign rst_n = rst_ni && started_q;

  // Interfaces
  mbp_vq_if vq ();
  mbp_bank_if port[3] ();
  mbp_code_if code ();
  mbp_regbus_if regs ();

  assign vq.push      = vq_push_i;
  assign vq.instr     = vq_instr_i;
  assign vq_full_o    = vq.full;
  assign vq_faulted_o = vq.faulted;
  assign vq_started_o = vq.started;
  assign vq_dropped_o = vq.dropped;

  for (genvar p = 0; p < 3; p++) begin : g_port
    assign port_req_o[p]   = port[p].req;
    assign port_open_o[p]  = port[p].open;
    assign port_write_o[p] = port[p].write;
    assign port_bank_o[p]  = port[p].bank;
    assign port_desc_o[p]  = port[p].desc;
    assign port_count_o[p] = port[p].count;
    assign port_wdata_o[p] = port[p].wdata;
    assign port[p].rvalid  = port_rvalid_i[p];
    assign port[p].rcount  = port_rcount_i[p];
    assign port[p].rdata   = port_rdata_i[p];
    assign port[p].refused = port_refused_i[p];
  end

  assign code.present   = code_present_i;
  assign code.chip      = code_chip_i;
  assign code_advance_o = code.advance;
  assign code_count_o   = code.count;

  assign regs.req       = reg_req_i;
  assign regs.we        = reg_we_i;
  assign regs.host      = reg_host_i;
  assign regs.addr      = reg_addr_i;
  assign regs.wdata     = reg_wdata_i;
  assign reg_rdata_o    = regs.rdata;
  assign reg_err_o      = regs.err;

  // Cluster
  mbp_alu_cluster u_alu (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .vq         (vq),
      .port_a     (port[0]),
      .port_b     (port[1]),
      .port_s     (port[2]),
      .code       (code),
      .regs       (regs),
      .irq_fault_o(irq_fault_o)
  );

endmodule
