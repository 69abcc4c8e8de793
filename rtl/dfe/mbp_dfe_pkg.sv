// ============================================================================
// mbp_dfe_pkg.sv  Front-end widths, configuration and queue entries
// ============================================================================

package mbp_dfe_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned TAPS_W = 7;
  localparam int unsigned DECIM_W = 2;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned SEG_W = 4;
  localparam int unsigned NUM_COEFS = FIR_MAX_TAPS / 2;
  localparam int unsigned COEF_IDX_W = $clog2(NUM_COEFS);
  localparam int unsigned IN_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 8;

  // Filter arithmetic
  localparam int unsigned NUM_SLOTS = CYCLES_PER_SAMPLE;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned PRE_W = IQ_W + 1;
  localparam int unsigned PROD_W = FIR_COEF_W + PRE_W;
  localparam int unsigned ACC_W = PROD_W + 5;
  localparam int unsigned FRAC_W = FIR_COEF_W - 1;

  typedef logic [SAMPLE_INDEX_W-1:0] index_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [NUM_COEFS-1:0][FIR_COEF_W-1:0] coef_set_t;

  // ==========================================================================
  // Channel configuration, from the DFE page
  // ==========================================================================
  typedef struct packed {
    logic                enable;
    logic                reset;
    logic [DECIM_W-1:0]  decim_log2;
    logic [TAPS_W-1:0]   taps;
    logic [BANK_W-1:0]   first_bank;
    logic [BANK_W-1:0]   second_bank;
    logic [SEG_W-1:0]    seg_log2;
    logic [OFFSET_W-1:0] base;
  } dfe_cfg_t;

  // DFE_CTRL and DFE_BUF fields
  localparam int unsigned BUF_FIRST_LSB = 0;
  localparam int unsigned BUF_SECOND_LSB = 4;
  localparam int unsigned BUF_SEG_LSB = 8;
  localparam int unsigned DFE_STATUS_OVERRUN = 0;
  localparam int unsigned INDEX_LO_W = 32;
  localparam int unsigned INDEX_HI_W = SAMPLE_INDEX_W - INDEX_LO_W;

  // ==========================================================================
  // Queue entries
  // ==========================================================================
  typedef struct packed {
    logic                completes;
    logic [SAMPLE_W-1:0] data;
  } dfe_in_t;

  typedef struct packed {
    index_t              index;
    logic [BANK_W-1:0]   bank;
    logic [OFFSET_W-1:0] offset;
    logic [SAMPLE_W-1:0] data;
  } dfe_out_t;

  // ==========================================================================
  // Accumulator adder
  // ==========================================================================

  // Synthesis makes a plain + into a ripple chain, which is too slow at this
  // width, so the filter's wide sums use this parallel-prefix form
  function automatic acc_t acc_add(input acc_t a, input acc_t b);
    logic [ACC_W-1:0] half_sum;
    logic [ACC_W-1:0] generate_bits;
    logic [ACC_W-1:0] propagate_bits;
    logic [ACC_W-1:0] generate_prev;
    logic [ACC_W-1:0] propagate_prev;
    half_sum       = a ^ b;
    generate_bits  = a & b;
    propagate_bits = half_sum;
    for (int distance = 1; distance < ACC_W; distance = distance * 2) begin
      generate_prev  = generate_bits;
      propagate_prev = propagate_bits;
      for (int i = distance; i < ACC_W; i++) begin
        generate_bits[i]  = generate_prev[i] | (propagate_prev[i] & generate_prev[i-distance]);
        propagate_bits[i] = propagate_prev[i] & propagate_prev[i-distance];
      end
    end
    return half_sum ^ {generate_bits[ACC_W-2:0], 1'b0};
  endfunction

endpackage
