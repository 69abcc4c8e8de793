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
      OWNER_FE,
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

  // ==========================================================================
  // Elements per step in distinct sub-blocks
  // ==========================================================================
  typedef enum logic [1:0] {
    ALLOW_ONE  = 2'd0,
    ALLOW_TWO  = 2'd1,
    ALLOW_FOUR = 2'd2,
    ALLOW_OVER = 2'd3
  } allow_e;

  // Only the stride modulo 4 matters, because circular bases and lengths are
  // multiples of 4. A paired stream ignores its stride.
  function automatic allow_e stream_allow(input amode_e mode, input logic [1:0] stride_low);
    if (mode == AMODE_BITREV) return ALLOW_ONE;
    if (mode == AMODE_PAIRED) return ALLOW_TWO;
    if (stride_low[0]) return ALLOW_FOUR;
    if (stride_low[1]) return ALLOW_TWO;
    return ALLOW_ONE;
  endfunction

  // Smallest reach that holds a step of count elements
  function automatic allow_e step_need(input logic [2:0] count);
    if (count <= 3'd1) return ALLOW_ONE;
    if (count == 3'd2) return ALLOW_TWO;
    if (count <= 3'd4) return ALLOW_FOUR;
    return ALLOW_OVER;
  endfunction

  // Cores in reset lose their banks and their port steps
  function automatic bit core_owner(input owner_e owner);
    return owner == OWNER_ALU || owner == OWNER_MAC;
  endfunction

endpackage
