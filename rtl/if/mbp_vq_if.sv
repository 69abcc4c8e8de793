// ============================================================================
// mbp_vq_if.sv  Vector queue from the controller to a sequencer
// ============================================================================

// push writes instr at the end of the cycle. full and faulted are registered
// levels; started pulses in the cycle after the oldest entry starts. dropped pulses
// in the cycle after a push that a fault in its cycle kept out of the queue.
interface mbp_vq_if;
  import mbp_pkg::*;

  logic    push;
  vinstr_t instr;
  logic    full;
  logic    faulted;
  logic    started;
  logic    dropped;

  modport ctl(output push, output instr, input full, input faulted, input started, input dropped);

  modport seq(input push, input instr, output full, output faulted, output started, output dropped);

  modport monitor(input push, input instr, input full, input faulted, input started, input dropped);
endinterface
