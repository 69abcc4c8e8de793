// ============================================================================
// mbp_job_if.sv  Job start and interrupts between the triggers and controller
// ============================================================================

// start pulses with entry in the cycle the controller must present entry to
// its instruction memory. wfi_wait is high while the controller waits.
interface mbp_job_if;
  import mbp_pkg::*;

  logic                start;
  logic [ITCM_AW-1:0]  entry;
  logic                wfi_wait;
  logic                in_job;
  logic                irq_ext;
  logic                irq_allow;

  modport evt(output start, output entry, output irq_ext, output irq_allow, input wfi_wait, input in_job);

  modport ctl(input start, input entry, input irq_ext, input irq_allow, output wfi_wait, output in_job);
endinterface
