// ============================================================================
// mbp_vq_if.sv  Vector queue from the controller to a sequencer
// ============================================================================

// push writes instr at the end of the cycle. full and faulted are registered
// levels; started pulses in the cycle the oldest entry starts.
interface mbp_vq_if;
  import mbp_pkg::*;

  logic    push;
  vinstr_t instr;
  logic    full;
  logic    faulted;
  logic    started;

  modport ctl(output push, output instr, input full, input faulted, input started);

  modport seq(input push, input instr, output full, output faulted, output started);

  modport monitor(input push, input instr, input full, input faulted, input started);
endinterface
