// ============================================================================
// mbp_cgen_jump.sv  Phase jump rows and their application
// ============================================================================

module mbp_cgen_jump
  import mbp_pkg::*;
  import mbp_cgen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jump written in this cycle, with the settings written before it
    input logic               start_i,
    input logic   [CTX_W-1:0] ctx_i,
    input ovsf_t              chips_i,
    input lfsr_t              poly_a_i,
    input lfsr_t              poly_b_i,
    input lfsr_t              low_a_i,
    input lfsr_t              low_b_i,
    input shift_t             shift_a_i,
    input shift_t             shift_b_i,
    input logic               fib_a_i,
    input logic               fib_b_i,
    input lfsr_t              jump_a_i,
    input lfsr_t              jump_b_i,

    // Landing two cycles later, on the state and step of that cycle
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

  // The rows are built with bit d-1 moved to the top bit, so that every
  // Galois step tests a fixed bit. The landing shifts back.
  typedef struct packed {
    lfsr_t  jump_top;
    lfsr_t  q_top;
    lfsr_t  low;
    shift_t shift;
    logic   fib;
    logic   hold;
  } jump_prep_t;

  typedef struct packed {
    row_set_t rows;
    lfsr_t    low;
    shift_t   shift;
    logic     fib;
    logic     hold;
  } jump_plan_t;

  // ==========================================================================
  // Alignment, in the cycle of the write
  // ==========================================================================
  function automatic jump_prep_t prepare(input lfsr_t poly, input lfsr_t low, input shift_t shift,
                                         input logic fib, input lfsr_t jump);
    jump_prep_t result;
    result.low      = low;
    result.shift    = shift;
    result.q_top    = low_part(poly, low) << result.shift;
    result.jump_top = (jump & low) << result.shift;
    result.fib      = fib;
    result.hold     = !low[0];
    return result;
  endfunction

  logic                   prep_valid_q;
  logic       [CTX_W-1:0] prep_ctx_q;
  ovsf_t                  prep_chips_q;
  jump_prep_t             prep_a_q;
  jump_prep_t             prep_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
    end else begin
      prep_valid_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      prep_ctx_q   <= ctx_i;
      prep_chips_q <= chips_i;
      prep_a_q     <= prepare(poly_a_i, low_a_i, shift_a_i, fib_a_i, jump_a_i);
      prep_b_q     <= prepare(poly_b_i, low_b_i, shift_b_i, fib_b_i, jump_b_i);
    end
  end

  // ==========================================================================
  // Rows G(r) = x^r J mod p, in the next cycle
  // ==========================================================================
  // Row r+1 is row r shifted, plus q when the top bit of row r was set. The
  // top bits are formed first as a narrow chain, and every row bit is then
  // a sum of them, so the wide rows stay off the serial path.
  function automatic jump_plan_t plan(input jump_prep_t prep);
    jump_plan_t            result;
    logic       [ROWS-2:0] tops;
    for (int r = 0; r < ROWS - 1; r++) begin
      tops[r] = (WIDTH - 1 - r >= 0) ? prep.jump_top[WIDTH-1-r] : 1'b0;
      for (int i = 0; i < r; i++) begin
        if (WIDTH - r + i >= 0 && WIDTH - r + i < WIDTH) begin
          tops[r] ^= tops[i] && prep.q_top[WIDTH-r+i];
        end
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int b = 0; b < WIDTH; b++) begin
        result.rows[r][b] = (b - r >= 0) ? prep.jump_top[b-r] : 1'b0;
        for (int i = 0; i < r; i++) begin
          if (b - r + 1 + i >= 0 && b - r + 1 + i < WIDTH) begin
            result.rows[r][b] ^= tops[i] && prep.q_top[b-r+1+i];
          end
        end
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
      land_q <= prep_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_valid_q) begin
      land_ctx_q   <= prep_ctx_q;
      land_chips_q <= prep_chips_q;
      plan_a_q     <= plan(prep_a_q);
      plan_b_q     <= plan(prep_b_q);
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
