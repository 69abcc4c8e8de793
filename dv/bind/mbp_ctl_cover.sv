// ============================================================================
// mbp_ctl_cover.sv  Test plan cover points of the controller
// ============================================================================

module mbp_ctl_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic waiting_i,
    input logic job_start_i,
    input logic irq_due_i,
    input logic mem_valid_i,
    input logic mem_exception_i,
    input logic mem_trap_i,
    input logic regbus_req_i,
    input logic irq_take_i
);

  // ==========================================================================
  // Jobs and interrupts
  // ==========================================================================
  cover_start_with_irq :
  cover property (@(posedge clk_i) disable iff (!rst_ni) waiting_i && job_start_i && irq_due_i);

  // ==========================================================================
  // Interrupts and precise traps
  // ==========================================================================
  cover_irq_at_refused_access :
  cover property (@(posedge clk_i) disable iff (!rst_ni) regbus_req_i && mem_trap_i && irq_due_i);

  // An interrupt taken in execute also reaches the memory stage as an
  // exception, so the cycle after a take is left out
  logic exception_due;
  assign exception_due = mem_valid_i && mem_exception_i && irq_due_i;

  cover_irq_at_mem_exception :
  cover property (@(posedge clk_i) disable iff (!rst_ni) exception_due && !$past(irq_take_i));

endmodule
