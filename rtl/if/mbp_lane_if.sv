// ============================================================================
// mbp_lane_if.sv  Lane operand feed from a load path to a datapath
// ============================================================================

interface mbp_lane_if #(
    parameter int unsigned LANES = mbp_pkg::ALU_LANES
);
  import mbp_pkg::*;

  logic                            valid;
  logic [LANES-1:0]                mask;
  logic [LANES-1:0][SAMPLE_W-1:0]  a;
  logic [LANES-1:0][SAMPLE_W-1:0]  b;
  logic                            first;
  logic                            last;

  modport load(output valid, output mask, output a, output b, output first, output last);

  modport datapath(input valid, input mask, input a, input b, input first, input last);
endinterface
