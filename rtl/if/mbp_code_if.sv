// ============================================================================
// mbp_code_if.sv  Code feed from the code generator to the ALU cluster
// ============================================================================

// chip[c][k] is chip k ahead of context c's current phase. advance consumes
// count chips of every context at the end of the cycle.
interface mbp_code_if;
  import mbp_pkg::*;

  logic                                         present;
  code_t [NUM_CTX-1:0][CHIPS_PER_STEP-1:0]      chip;
  logic                                         advance;
  logic  [2:0]                                  count;

  modport gen(output present, output chip, input advance, input count);

  modport user(input present, input chip, output advance, output count);
endinterface
