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
  typedef logic [SHIFT_W-1:0] shift_t;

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
    lfsr_t            low;
    shift_t           shift;
  } cwrite_t;

  // A jump needs the top bits of the rows G(0) to G(d+2), and they follow
  // from J and the power series 1 / (1 + c1 x + c2 x^2 + ...), where ck is
  // bit 25-k of the aligned q. The series depends on the polynomial only.
  localparam int unsigned SERIES_W = LFSR_W + CHIPS_PER_STEP - 1;
  typedef logic [SERIES_W-1:0] series_t;

  // Copies of the landing select, one per group of state bits
  localparam int unsigned PICK_BITS = 5;
  localparam int unsigned PICK_GROUPS = (LFSR_W + PICK_BITS - 1) / PICK_BITS;
  typedef logic [PICK_GROUPS-1:0][NUM_CTX-1:0] pick_t;

  // Settings of one LFSR that a jump uses, as written before the jump
  typedef struct packed {
    lfsr_t   poly;
    lfsr_t   low;
    shift_t  shift;
    logic    fib;
    series_t series;
  } jump_src_t;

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
  // Balanced parity
  // ==========================================================================

  // Synthesis keeps the order of an XOR reduction, so wide parities on the
  // serial paths are written as explicit trees
  localparam int unsigned PARITY_W = 32;

  function automatic logic parity(input logic [PARITY_W-1:0] bits);
    logic [PARITY_W-1:0] level;
    level = bits;
    for (int width = PARITY_W / 2; width >= 1; width /= 2) begin
      for (int i = 0; i < width; i++) level[i] = level[2*i] ^ level[2*i+1];
    end
    return level[0];
  endfunction

  function automatic logic parity_lfsr(input lfsr_t bits);
    return parity(PARITY_W'(bits));
  endfunction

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

  // The carries (Galois) and new bits (Fibonacci) of the next four steps.
  // Carry k is base k plus earlier carries weighted by top bits of q, so
  // the weights are unrolled onto the bases, which leaves no carry waiting
  // for another.
  typedef logic [CHIPS_PER_STEP-1:0] carries_t;

  function automatic carries_t lfsr_carries(input lfsr_t state, input lfsr_t poly, input lfsr_t low,
                                            input logic fib);
    carries_t                      base;
    carries_t                      q_top;
    carries_t [CHIPS_PER_STEP-1:0] weight;
    carries_t                      carry;
    lfsr_t                         top;
    lfsr_t                         kept;
    lfsr_t                         q;
    top  = top_bit(low);
    kept = state & low;
    q    = low_part(poly, low);
    for (int unsigned i = 0; i < CHIPS_PER_STEP; i++) begin
      base[i]  = fib ? parity_lfsr((kept >> i) & q) : |(kept & (top >> i));
      q_top[i] = |(q & (top >> i));
    end

    // weight[k][j] is the share of base j in carry k, from the settings alone
    for (int unsigned k = 0; k < CHIPS_PER_STEP; k++) begin
      weight[k]    = '0;
      weight[k][k] = 1'b1;
      for (int unsigned m = 0; m < k; m++) weight[k] ^= weight[m] & {CHIPS_PER_STEP{q_top[k-1-m]}};
    end
    for (int unsigned k = 0; k < CHIPS_PER_STEP; k++) carry[k] = ^(weight[k] & base);
    return carry;
  endfunction

  // The state c chips on, for a step of c = 1 to 4 chips, is the kept state
  // shifted by c plus, for each carry j below c, a pattern of the settings
  function automatic lfsr_t lfsr_next(input lfsr_t state, input lfsr_t poly, input lfsr_t low,
                                      input logic fib, input carries_t carry,
                                      input logic [STEP_COUNT_W-1:0] chips);
    lfsr_t top;
    lfsr_t kept;
    lfsr_t q;
    lfsr_t next;
    lfsr_t pattern;
    top  = top_bit(low);
    kept = state & low;
    q    = low_part(poly, low);
    next = '0;
    for (int unsigned c = 1; c <= CHIPS_PER_STEP; c++) begin
      if (chips == STEP_COUNT_W'(c)) next = fib ? (kept >> c) : ((kept << c) & low);
    end
    for (int unsigned j = 0; j < CHIPS_PER_STEP; j++) begin
      pattern = '0;
      for (int unsigned c = j + 1; c <= CHIPS_PER_STEP; c++) begin
        if (chips == STEP_COUNT_W'(c))
          pattern = fib ? (top >> (c - 1 - j)) : ((q << (c - 1 - j)) & low);
      end
      next ^= pattern & {LFSR_W{carry[j]}};
    end
    return next;
  endfunction

  // parity(M AND state k chips ahead), with M already inside the degree.
  // The mask is moved onto the current state and the carries enter through
  // parities of the settings alone, so a carry drives a few gates only.
  typedef logic [CHIPS_PER_STEP-1:0] chip_parity_t;

  function automatic chip_parity_t masked_parity(input lfsr_t state, input lfsr_t poly,
                                                 input lfsr_t low, input logic fib,
                                                 input carries_t carry, input lfsr_t mask);
    chip_parity_t result;
    lfsr_t        top;
    lfsr_t        q;
    lfsr_t        moved;
    logic         weight;
    top = top_bit(low);
    q   = low_part(poly, low);
    for (int unsigned k = 0; k < CHIPS_PER_STEP; k++) begin
      moved     = fib ? (mask << k) : (mask >> k);
      result[k] = parity_lfsr(state & low & moved);
      for (int unsigned j = 0; j < k; j++) begin
        weight = fib ? |(mask & (top >> (k - 1 - j))) :
            parity_lfsr((q << (k - 1 - j)) & low & mask);
        result[k] ^= weight && carry[j];
      end
    end
    return result;
  endfunction

  // Degree from the low mask, and the left shift that puts bit d-1 at the top
  function automatic shift_t align_shift(input lfsr_t low);
    shift_t degree;
    degree = '0;
    for (int j = 0; j < LFSR_W; j++) degree += SHIFT_W'(low[j]);
    return SHIFT_W'(LFSR_W) - degree;
  endfunction

  // Aligned low part of the feedback polynomial, bit d-1 at the top
  function automatic lfsr_t aligned_q(input lfsr_t poly, input lfsr_t low, input shift_t shift);
    return low_part(poly, low) << shift;
  endfunction

  // Truncated product of two series, each coefficient a balanced parity
  function automatic series_t series_mul(input series_t a, input series_t b);
    series_t product;
    series_t terms;
    for (int n = 0; n < SERIES_W; n++) begin
      terms = '0;
      for (int i = 0; i <= n; i++) terms[i] = a[i] && b[n-i];
      product[n] = parity(PARITY_W'(terms));
    end
    return product;
  endfunction

  // Inverse of f = 1 + sum of ck x^k by Newton steps g = f g^2, each of
  // which doubles the exact coefficients, so the serial depth is five
  // products rather than 28 chained steps
  function automatic series_t inverse_series(input lfsr_t q_top);
    series_t f;
    series_t g;
    series_t square;
    f = series_t'(1);
    for (int k = 1; k <= LFSR_W; k++) begin
      if (k < SERIES_W) f[k] = q_top[LFSR_W-k];
    end
    g = series_t'(1);
    for (int exact = 1; exact < SERIES_W; exact *= 2) begin
      square = '0;
      for (int i = 0; 2 * i < SERIES_W; i++) square[2*i] = g[i];
      g = series_mul(f, square);
    end
    return g;
  endfunction

endpackage
