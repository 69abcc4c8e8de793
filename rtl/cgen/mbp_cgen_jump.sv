// ============================================================================
// mbp_cgen_jump.sv  Phase jump rows and their application
// ============================================================================

module mbp_cgen_jump
  import mbp_pkg::*;
  import mbp_cgen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jump written in this cycle
    input logic              start_i,
    input logic  [CTX_W-1:0] ctx_i,
    input ovsf_t             chips_i,

    // Settings of the planned context as written before its jump
    output logic      [CTX_W-1:0] plan_ctx_o,
    input  jump_src_t             src_a_i,
    input  jump_src_t             src_b_i,
    input  lfsr_t                 jump_a_i,
    input  lfsr_t                 jump_b_i,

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
  logic              plan_valid_q;
  logic  [CTX_W-1:0] plan_ctx_q;
  ovsf_t             plan_chips_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
    end else begin
      plan_valid_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      plan_ctx_q   <= ctx_i;
      plan_chips_q <= chips_i;
    end
  end

  assign plan_ctx_o = plan_ctx_q;

  // ==========================================================================
  // Rows G(r) = x^r J mod p, in the next cycle
  // ==========================================================================

  // The rows are built with bit d-1 moved to the top bit. Row r+1 is row r
  // shifted, plus q when the top bit of row r was set, so the top bits obey
  // t(r) = J(24-r) + sum of q(25-k) t(r-k). Their series is J's times the
  // polynomial's inverse series, and every row bit is a sum of them.
  function automatic jump_plan_t plan(input jump_src_t src, input lfsr_t jump);
    jump_plan_t result;
    lfsr_t      q_top;
    lfsr_t      jump_top;
    series_t    jump_series;
    series_t    tops;
    series_t    terms;
    q_top    = aligned_q(src.poly, src.low, src.shift);
    jump_top = (jump & src.low) << src.shift;
    for (int r = 0; r < SERIES_W; r++) begin
      jump_series[r] = (WIDTH - 1 - r >= 0) ? jump_top[WIDTH-1-r] : 1'b0;
    end
    tops = series_mul(jump_series, src.series);
    for (int r = 0; r < ROWS; r++) begin
      for (int b = 0; b < WIDTH; b++) begin
        terms = '0;
        for (int i = 0; i < r; i++) begin
          if (b - r + 1 + i >= 0 && b - r + 1 + i < WIDTH) terms[i] = tops[i] && q_top[b-r+1+i];
        end
        result.rows[r][b] = ((b - r >= 0) ? jump_top[b-r] : 1'b0) ^ (^terms);
      end
    end
    result.low   = src.low;
    result.shift = src.shift;
    result.fib   = src.fib;
    result.hold  = !src.low[0];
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
      plan_a_q     <= plan(src_a_i, jump_a_i);
      plan_b_q     <= plan(src_b_i, jump_b_i);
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
    for (int unsigned r = 0; r < LFSR_W; r++) out[r] = ^(matrix[r] & in);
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
