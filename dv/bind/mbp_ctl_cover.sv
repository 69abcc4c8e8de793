// ============================================================================
// mbp_ctl_cover.sv  Test plan cover points of the controller
// ============================================================================

module mbp_ctl_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic waiting_i,
    input logic job_start_i,
    input logic irq_due_i
);

  // ==========================================================================
  // Jobs and interrupts
  // ==========================================================================
  cover_start_with_irq :
  cover property (@(posedge clk_i) disable iff (!rst_ni) waiting_i && job_start_i && irq_due_i);

endmodule
