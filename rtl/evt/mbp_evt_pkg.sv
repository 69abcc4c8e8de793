// ============================================================================
// mbp_evt_pkg.sv  Trigger and interrupt field layout
// ============================================================================

package mbp_evt_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int unsigned CFG_ARM = 0;
  localparam int unsigned CFG_CHANNEL = 4;
  localparam int unsigned INDEX_HI_W = SAMPLE_INDEX_W - XLEN;
  localparam int unsigned ENTRY_LSB = 2;
  localparam int unsigned ENTRY_W = ITCM_AW - ENTRY_LSB;
  localparam int unsigned GUARD_W = 16;
  localparam int unsigned JOB_RUNNING = 8;
  localparam int unsigned LATE_W = 32;
  localparam int unsigned CHANNEL_W = $clog2(NUM_CHANNELS);

  // Offset bits that pick a trigger and its register
  localparam int unsigned TRIG_SEL_LSB = 4;
  localparam int unsigned TRIG_REG_LSB = 2;

  // ==========================================================================
  // Start timing
  // ==========================================================================
  // A pending start counts up from 0 in the cycle after its trigger fired and
  // is due at DUE_COUNT, which is six cycles after its sample was stored.
  localparam int unsigned DUE_W = 2;
  localparam logic [DUE_W-1:0] DUE_COUNT = 2'd3;

  // ==========================================================================
  // Index comparison modulo 2^48 over half the range
  // ==========================================================================
  localparam int unsigned HALF_W = SAMPLE_INDEX_W / 2;

  typedef logic [SAMPLE_INDEX_W-1:0] sample_index_t;

  // Difference a - b as a carry-select subtractor. Both upper halves are
  // formed in parallel with the lower one, so the longest carry chain is 24
  // bits and one compare fits a cycle with room for the operand mux.
  function automatic sample_index_t index_diff(input sample_index_t a, input sample_index_t b);
    logic [  HALF_W:0] low;
    logic [HALF_W-1:0] high_no_borrow;
    logic [HALF_W-1:0] high_borrow;
    low            = {1'b0, a[HALF_W-1:0]} - {1'b0, b[HALF_W-1:0]};
    high_no_borrow = a[SAMPLE_INDEX_W-1:HALF_W] - b[SAMPLE_INDEX_W-1:HALF_W];
    high_borrow    = a[SAMPLE_INDEX_W-1:HALF_W] + ~b[SAMPLE_INDEX_W-1:HALF_W];
    return {low[HALF_W] ? high_borrow : high_no_borrow, low[HALF_W-1:0]};
  endfunction

endpackage
