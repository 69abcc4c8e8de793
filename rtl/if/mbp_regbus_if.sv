// ============================================================================
// mbp_regbus_if.sv  Register bus between the decoder and the units
// ============================================================================

// A request is valid for one cycle (cycle m). err answers in the same cycle,
// rdata in cycle m+1. A write takes effect at the end of cycle m.
interface mbp_regbus_if;
  import mbp_pkg::*;

  logic                req;
  logic                we;
  logic                host;
  logic [REG_AW-1:0]   addr;
  logic [XLEN-1:0]     wdata;
  logic [XLEN-1:0]     rdata;
  logic                err;

  modport master(output req, output we, output host, output addr, output wdata, input rdata, input err);

  modport slave(input req, input we, input host, input addr, input wdata, output rdata, output err);

  modport monitor(input req, input we, input host, input addr, input wdata, input rdata, input err);
endinterface
