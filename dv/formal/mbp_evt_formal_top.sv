// ============================================================================
// mbp_evt_formal_top.sv  Trigger unit proof harness
// ============================================================================

module mbp_evt_formal_top
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_i,

    // Register bus
    input logic              reg_req_i,
    input logic              reg_we_i,
    input logic              reg_host_i,
    input logic [REG_AW-1:0] reg_addr_i,
    input logic [  XLEN-1:0] reg_wdata_i,

    // Front end
    input logic [NUM_CHANNELS-1:0]                     stored_i,
    input logic [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0] index_i,
    input logic [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0] next_index_i,
    input logic [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0] guard_index_i,
    input logic [NUM_CHANNELS-1:0]                     running_i,

    // Controller
    input logic               wfi_wait_i,
    input logic               in_job_i,
    input logic [NUM_IRQ-1:0] irq_set_i,

    // Watched trigger of the guard property
    input logic [TRIG_W-1:0] watch_i
);

  mbp_regbus_if regbus ();
  mbp_evt_if evt ();
  mbp_job_if job ();
  mbp_irq_if irq ();

  assign regbus.req      = reg_req_i;
  assign regbus.we       = reg_we_i;
  assign regbus.host     = reg_host_i;
  assign regbus.addr     = reg_addr_i;
  assign regbus.wdata    = reg_wdata_i;
  assign evt.stored      = stored_i;
  assign evt.index       = index_i;
  assign evt.next_index  = next_index_i;
  assign evt.guard_index = guard_index_i;
  assign evt.running     = running_i;
  assign job.wfi_wait    = wfi_wait_i;
  assign job.in_job      = in_job_i;
  assign irq.set         = irq_set_i;

  /* verilator lint_off UNUSEDSIGNAL */
  logic irq_out;
  /* verilator lint_on UNUSEDSIGNAL */

  mbp_evt u_evt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .core_rst_i(core_rst_i),
      .regbus    (regbus),
      .evt       (evt),
      .job       (job),
      .irq       (irq),
      .irq_o     (irq_out)
  );

endmodule
