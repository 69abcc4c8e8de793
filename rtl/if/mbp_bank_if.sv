// ============================================================================
// mbp_bank_if.sv  Bank stream port between a port, the crossbar and a bank
// ============================================================================

// A step presented in cycle p enters its bank in cycle p+1, is refused in
// cycle p+2 or returns read data in cycle p+3 (BANK_READ_LATENCY). The step
// that opens a stream carries the descriptor; later steps carry only count.
interface mbp_bank_if;
  import mbp_pkg::*;

  // Port to bank
  logic                                req;
  logic                                open;
  logic                                write;
  logic [BANK_W-1:0]                   bank;
  stream_desc_t                        desc;
  logic [2:0]                          count;
  logic [SUBBLOCKS-1:0][SAMPLE_W-1:0]  wdata;

  // Bank to port
  logic                                rvalid;
  logic [2:0]                          rcount;
  logic [SUBBLOCKS-1:0][SAMPLE_W-1:0]  rdata;
  logic                                refused;

  modport port(
      output req,
      output open,
      output write,
      output bank,
      output desc,
      output count,
      output wdata,
      input rvalid,
      input rcount,
      input rdata,
      input refused
  );

  modport bank_side(
      input req,
      input open,
      input write,
      input bank,
      input desc,
      input count,
      input wdata,
      output rvalid,
      output rcount,
      output rdata,
      output refused
  );

  modport monitor(
      input req,
      input open,
      input write,
      input bank,
      input desc,
      input count,
      input wdata,
      input rvalid,
      input rcount,
      input rdata,
      input refused
  );
endinterface
