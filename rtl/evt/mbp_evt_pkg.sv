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
  typedef logic [SAMPLE_INDEX_W-1:0] sample_index_t;

  // Difference a - b as a + ~b + 1 in parallel-prefix form. A carry-select
  // split into 24-bit ripple halves missed the clock once the front end drove
  // real indices through the channel select.
  function automatic sample_index_t index_diff(input sample_index_t a, input sample_index_t b);
    sample_index_t inverse;
    sample_index_t half_sum;
    sample_index_t generate_bits;
    sample_index_t propagate_bits;
    sample_index_t generate_prev;
    sample_index_t propagate_prev;
    inverse          = ~b;
    half_sum         = a ^ inverse;
    generate_bits    = a & inverse;
    propagate_bits   = half_sum;
    generate_bits[0] = generate_bits[0] | half_sum[0];
    for (int distance = 1; distance < SAMPLE_INDEX_W; distance = distance * 2) begin
      generate_prev  = generate_bits;
      propagate_prev = propagate_bits;
      for (int i = distance; i < SAMPLE_INDEX_W; i++) begin
        generate_bits[i]  = generate_prev[i] | (propagate_prev[i] & generate_prev[i-distance]);
        propagate_bits[i] = propagate_prev[i] & propagate_prev[i-distance];
      end
    end
    return half_sum ^ {generate_bits[SAMPLE_INDEX_W-2:0], 1'b1};
  endfunction

endpackage
