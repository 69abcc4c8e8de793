// ============================================================================
// top_irq_bell.svh  irq_o edge log of the doorbell test
// ============================================================================

`include "irq_edge_log.svh"

task automatic hook_configure();
  open_irq_log();
endtask

task automatic hook_before_release();
endtask

task automatic hook_running();
  wait (program_done);
endtask

task automatic hook_after_end();
  close_irq_log();
endtask
