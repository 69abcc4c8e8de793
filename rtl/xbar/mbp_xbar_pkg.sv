// ============================================================================
// mbp_xbar_pkg.sv  Crossbar port owners and counter layout
// ============================================================================

package mbp_xbar_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Port owners, in port_e order
  // ==========================================================================
  localparam owner_e PORT_OWNER[NUM_PORTS] = '{
      OWNER_ALU,
      OWNER_ALU,
      OWNER_ALU,
      OWNER_MAC,
      OWNER_MAC,
      OWNER_MAC,
      OWNER_DMA,
      OWNER_FE,
      OWNER_FE
  };

  // ==========================================================================
  // Bank sample counters
  // ==========================================================================
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned COUNT_SEL_LSB = 6;
  localparam int unsigned COUNT_BANK_LSB = 3;
  localparam int unsigned COUNT_WR_BIT = 2;
  localparam int unsigned OWN_FIELD_W = 3;
  localparam int unsigned TABLE_NIBBLE = 4;

  // Cores in reset lose their banks and their port steps
  function automatic bit core_owner(input owner_e owner);
    return owner == OWNER_ALU || owner == OWNER_MAC;
  endfunction

endpackage
