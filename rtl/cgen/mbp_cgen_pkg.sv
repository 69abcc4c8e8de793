// ============================================================================
// mbp_cgen_pkg.sv  Code generator fields and LFSR arithmetic
// ============================================================================

package mbp_cgen_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Widths and register fields
  // ==========================================================================
  localparam int unsigned LFSR_W = LFSR_MAX_W;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned OVSF_W = 9;
  localparam int unsigned LOG_SF_W = 4;
  localparam int unsigned CFG_W = 5;
  localparam int unsigned STEP_COUNT_W = 3;

  localparam int unsigned OVSF_CODE_LSB = 0;
  localparam int unsigned OVSF_LOG_SF_LSB = 16;
  localparam int unsigned OVSF_COUNT_LSB = 20;
  localparam int unsigned WRITE_W = OVSF_COUNT_LSB + OVSF_W;

  localparam int unsigned CFG_GOLD = 0;
  localparam int unsigned CFG_OVSF = 1;
  localparam int unsigned CFG_ZERO = 2;
  localparam int unsigned CFG_FIB_A = 3;
  localparam int unsigned CFG_FIB_B = 4;

  typedef logic [LFSR_W-1:0] lfsr_t;
  typedef logic [OVSF_W-1:0] ovsf_t;
  typedef lfsr_t [LFSR_W-1:0] jump_rows_t;

  // Context registers, one code per writable register
  typedef enum logic [3:0] {
    CREG_POLY_A  = 4'd0,
    CREG_POLY_B  = 4'd1,
    CREG_STATE_A = 4'd2,
    CREG_STATE_B = 4'd3,
    CREG_MASK_AI = 4'd4,
    CREG_MASK_BI = 4'd5,
    CREG_MASK_AQ = 4'd6,
    CREG_MASK_BQ = 4'd7,
    CREG_OVSF    = 4'd8,
    CREG_JUMP_A  = 4'd9,
    CREG_JUMP_B  = 4'd10,
    CREG_JUMP_N  = 4'd11,
    CREG_CFG     = 4'd12
  } creg_e;

  // Register write on its way to the contexts
  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    creg_e            creg;
    logic [XLEN-1:0]  data;
  } cwrite_t;

  // Settings of a context that shape its chips
  typedef struct packed {
    lfsr_t               poly_a;
    lfsr_t               poly_b;
    lfsr_t               mask_ai;
    lfsr_t               mask_bi;
    lfsr_t               mask_aq;
    lfsr_t               mask_bq;
    ovsf_t               code;
    logic [LOG_SF_W-1:0] log_sf;
    logic [CFG_W-1:0]    cfg;
  } ctx_cfg_t;

  // ==========================================================================
  // LFSR arithmetic
  // ==========================================================================

  // Bits below the degree, set from the highest tap down
  function automatic lfsr_t low_mask(input lfsr_t poly);
    lfsr_t mask;
    mask[LFSR_W-1] = poly[LFSR_W-1];
    for (int j = LFSR_W - 2; j >= 0; j--) mask[j] = mask[j+1] || poly[j];
    return mask;
  endfunction

  // Bit d-1, where d is the degree
  function automatic lfsr_t top_bit(input lfsr_t low);
    return low & ~(low >> 1);
  endfunction

  // Low part q of the feedback polynomial
  function automatic lfsr_t low_part(input lfsr_t poly, input lfsr_t low);
    return ((poly << 1) | lfsr_t'(1)) & low;
  endfunction

  // One advance. The caller holds the state when the polynomial is zero.
  function automatic lfsr_t lfsr_step(input lfsr_t state, input lfsr_t low, input lfsr_t q,
                                      input logic fib);
    lfsr_t top;
    lfsr_t kept;
    logic  carry;
    logic  feedback;
    top      = top_bit(low);
    kept     = state & low;
    carry    = |(kept & top);
    feedback = ^(kept & q);
    if (fib) return (kept >> 1) | (top & {LFSR_W{feedback}});
    return ((kept << 1) & low) ^ (q & {LFSR_W{carry}});
  endfunction

  // Degree from the low mask, and the left shift that puts bit d-1 at the top
  function automatic logic [SHIFT_W-1:0] align_shift(input lfsr_t low);
    logic [SHIFT_W-1:0] degree;
    degree = '0;
    for (int j = 0; j < LFSR_W; j++) degree += SHIFT_W'(low[j]);
    return SHIFT_W'(LFSR_W) - degree;
  endfunction

endpackage
