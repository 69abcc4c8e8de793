// ============================================================================
// mbp_irq_if.sv  Interrupt source pulses to the interrupt controller
// ============================================================================

interface mbp_irq_if;
  import mbp_pkg::*;

  logic [NUM_IRQ-1:0] set;

  modport source(output set);

  modport sink(input set);
endinterface
