// ============================================================================
// mbp_cgen_jump.sv  Phase jump rows and their application
// ============================================================================

module mbp_cgen_jump
  import mbp_pkg::*;
  import mbp_cgen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jump written in this cycle, with its context's settings written up to
    // two cycles before
    input logic                  start_i,
    input logic      [CTX_W-1:0] ctx_i,
    input ovsf_t                 chips_i,
    input jump_src_t             src_a_i,
    input jump_src_t             src_b_i,
    input lfsr_t                 jump_a_i,
    input lfsr_t                 jump_b_i,

    // Inverse series of a polynomial written in the cycle before the jump,
    // which is ready one cycle after the jump's write
    input logic    series_late_a_i,
    input logic    series_late_b_i,
    input series_t late_series_i,

    // Landing, on the state and step of that cycle
    input  logic                     advance_i,
    input  logic  [STEP_COUNT_W-1:0] count_i,
    output logic                     land_o,
    output logic  [       CTX_W-1:0] land_ctx_o,
    input  lfsr_t                    state_a_i,
    input  lfsr_t                    state_b_i,
    output lfsr_t                    state_a_o,
    output lfsr_t                    state_b_o,
    output ovsf_t                    chips_o
);

  // Rows G(0) to G(d-1+4), so that a landing can fold in the step's advance
  localparam int unsigned ROWS = LFSR_W + CHIPS_PER_STEP;
  localparam int WIDTH = LFSR_W;

  typedef lfsr_t [ROWS-1:0] row_set_t;

  typedef struct packed {
    row_set_t rows;
    lfsr_t    low;
    shift_t   shift;
    logic     fib;
    logic     hold;
  } jump_plan_t;

  // ==========================================================================
  // Write cycle
  // ==========================================================================
  // J and q are aligned so that bit d-1 sits at the top bit
  typedef struct packed {
    lfsr_t   jump_top;
    lfsr_t   q_top;
    lfsr_t   low;
    shift_t  shift;
    logic    fib;
    logic    hold;
    series_t series;
  } jump_prep_t;

  function automatic jump_prep_t prepare(input jump_src_t src, input lfsr_t jump);
    jump_prep_t result;
    result.jump_top = (jump & src.low) << src.shift;
    result.q_top    = aligned_q(src.poly, src.low, src.shift);
    result.low      = src.low;
    result.shift    = src.shift;
    result.fib      = src.fib;
    result.hold     = !src.low[0];
    result.series   = src.series;
    return result;
  endfunction

  logic                   plan_valid_q;
  logic       [CTX_W-1:0] plan_ctx_q;
  ovsf_t                  plan_chips_q;
  jump_prep_t             prep_a_q;
  jump_prep_t             prep_b_q;
  logic                   series_late_a_q;
  logic                   series_late_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
    end else begin
      plan_valid_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      plan_ctx_q      <= ctx_i;
      plan_chips_q    <= chips_i;
      prep_a_q        <= prepare(src_a_i, jump_a_i);
      prep_b_q        <= prepare(src_b_i, jump_b_i);
      series_late_a_q <= series_late_a_i;
      series_late_b_q <= series_late_b_i;
    end
  end

  // A series still on its way in the write cycle is taken now
  jump_prep_t prep_a;
  jump_prep_t prep_b;

  always_comb begin
    prep_a = prep_a_q;
    prep_b = prep_b_q;
    if (series_late_a_q) prep_a.series = late_series_i;
    if (series_late_b_q) prep_b.series = late_series_i;
  end

  // ==========================================================================
  // Rows G(r) = x^r J mod p, in the next cycle
  // ==========================================================================

  // Row r+1 is row r shifted, plus q when the top bit of row r was set, so
  // the top bits obey t(r) = J(24-r) + sum of q(25-k) t(r-k). Their series
  // is J's times the polynomial's inverse series.

  // Row bit (r, b) sums t(i) q(b-r+1+i) over i < r, so the bits of one
  // diagonal b-r are the prefix sums of one sequence. A prefix network per
  // diagonal keeps each top bit driving one gate per diagonal.
  localparam int DIAG_LO = 1 - int'(ROWS);
  localparam int DIAG_HI = WIDTH;

  function automatic series_t prefix_sum(input series_t terms);
    series_t sums;
    sums = terms;
    for (int level = 0; (1 << level) < SERIES_W; level++) begin
      for (int i = 0; i < SERIES_W; i++) begin
        if (((i >> level) & 1) != 0) sums[i] ^= sums[((i>>level)<<level)-1];
      end
    end
    return sums;
  endfunction

  function automatic jump_plan_t plan(input jump_prep_t prep);
    jump_plan_t result;
    lfsr_t      q_top;
    lfsr_t      jump_top;
    series_t    jump_series;
    series_t    tops;
    series_t    terms;
    series_t    sums;
    q_top    = prep.q_top;
    jump_top = prep.jump_top;
    for (int r = 0; r < SERIES_W; r++) begin
      jump_series[r] = (WIDTH - 1 - r >= 0) ? jump_top[WIDTH-1-r] : 1'b0;
    end
    tops = series_mul(jump_series, prep.series);
    for (int r = 0; r < ROWS; r++) begin
      for (int b = 0; b < WIDTH; b++) result.rows[r][b] = (b - r >= 0) ? jump_top[b-r] : 1'b0;
    end
    for (int u = DIAG_LO; u <= DIAG_HI; u++) begin
      for (int i = 0; i < SERIES_W; i++) begin
        terms[i] = (u + i >= 0 && u + i < WIDTH) ? (tops[i] && q_top[u+i]) : 1'b0;
      end
      sums = prefix_sum(terms);
      for (int r = 1; r < ROWS; r++) begin
        if (u + r - 1 >= 0 && u + r - 1 < WIDTH) result.rows[r][u+r-1] ^= sums[r-1];
      end
    end
    result.low   = prep.low;
    result.shift = prep.shift;
    result.fib   = prep.fib;
    result.hold  = prep.hold;
    return result;
  endfunction

  logic                   land_q;
  logic       [CTX_W-1:0] land_ctx_q;
  ovsf_t                  land_chips_q;
  jump_plan_t             plan_a_q;
  jump_plan_t             plan_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      land_q <= 1'b0;
    end else begin
      land_q <= plan_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan_valid_q) begin
      land_ctx_q   <= plan_ctx_q;
      land_chips_q <= plan_chips_q;
      plan_a_q     <= plan(prep_a);
      plan_b_q     <= plan(prep_b);
    end
  end

  // ==========================================================================
  // Landing
  // ==========================================================================

  // Advancing by c chips and jumping commute, and both together take the
  // rows G(i+c). A Fibonacci bit r is the parity of its row with the state,
  // a Galois state sums the rows of its set bits, so it takes the
  // transposed matrix. Rows and columns at and above d are cleared.
  function automatic lfsr_t land(input jump_plan_t plan_in, input logic [STEP_COUNT_W-1:0] chips,
                                 input lfsr_t state);
    jump_rows_t picked;
    jump_rows_t matrix;
    lfsr_t      in;
    lfsr_t      out;
    for (int unsigned i = 0; i < LFSR_W; i++) begin
      picked[i] = plan_in.rows[i];
      for (int unsigned c = 1; c <= CHIPS_PER_STEP; c++) begin
        if (chips == STEP_COUNT_W'(c)) picked[i] = plan_in.rows[i+c];
      end
      if (!plan_in.low[i]) picked[i] = '0;
    end
    for (int unsigned r = 0; r < LFSR_W; r++) begin
      for (int unsigned b = 0; b < LFSR_W; b++) begin
        matrix[r][b] = plan_in.fib ? picked[r][b] : picked[b][r];
      end
    end
    in = plan_in.fib ? (state << plan_in.shift) : state;
    for (int unsigned r = 0; r < LFSR_W; r++) out[r] = parity_lfsr(matrix[r] & in);
    out = plan_in.fib ? out : (out >> plan_in.shift);
    return plan_in.hold ? state : out;
  endfunction

  logic [STEP_COUNT_W-1:0] step_chips;

  assign step_chips = advance_i ? count_i : '0;
  assign land_o     = land_q;
  assign land_ctx_o = land_ctx_q;
  assign state_a_o  = land(plan_a_q, step_chips, state_a_i);
  assign state_b_o  = land(plan_b_q, step_chips, state_b_i);
  assign chips_o    = land_chips_q;

endmodule
