// ============================================================================
// mbp_cgen_jump.sv  Phase jump rows and their application
// ============================================================================

module mbp_cgen_jump
  import mbp_pkg::*;
  import mbp_cgen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jump written in the previous cycle, with the settings it uses
    input logic              start_i,
    input logic  [CTX_W-1:0] ctx_i,
    input ovsf_t             chips_i,
    input lfsr_t             poly_a_i,
    input lfsr_t             poly_b_i,
    input logic              fib_a_i,
    input logic              fib_b_i,
    input lfsr_t             jump_a_i,
    input lfsr_t             jump_b_i,

    // Landing, one cycle later, on the advanced state of the context
    output logic              land_o,
    output logic  [CTX_W-1:0] land_ctx_o,
    input  lfsr_t             next_a_i,
    input  lfsr_t             next_b_i,
    output lfsr_t             state_a_o,
    output lfsr_t             state_b_o,
    output ovsf_t             chips_o
);

  // ==========================================================================
  // Rows G(r) = x^r J mod p
  // ==========================================================================

  // The rows are built with bit d-1 moved to the top bit, so that every
  // Galois step tests a fixed bit. The landing shifts back.
  typedef struct packed {
    jump_rows_t         rows;
    logic [SHIFT_W-1:0] shift;
    logic               fib;
    logic               hold;
  } jump_plan_t;

  function automatic jump_plan_t plan(input lfsr_t poly, input logic fib, input lfsr_t jump);
    jump_plan_t result;
    lfsr_t      low;
    lfsr_t      q_top;
    jump_rows_t g;
    low          = low_mask(poly);
    result.shift = align_shift(low);
    q_top        = low_part(poly, low) << result.shift;
    g[0]         = (jump & low) << result.shift;
    for (int unsigned r = 1; r < LFSR_W; r++) begin
      g[r] = (g[r-1] << 1) ^ (q_top & {LFSR_W{g[r-1][LFSR_W-1]}});
    end
    for (int unsigned r = 0; r < LFSR_W; r++) begin
      if (!low[r]) g[r] = '0;
    end

    // A Fibonacci bit r is the parity of G(r) with the state, a Galois state
    // sums the rows of its set bits, so it takes the transposed matrix
    for (int unsigned r = 0; r < LFSR_W; r++) begin
      for (int unsigned b = 0; b < LFSR_W; b++) begin
        result.rows[r][b] = fib ? g[r][b] : g[b][r];
      end
    end
    result.fib  = fib;
    result.hold = (poly == '0);
    return result;
  endfunction

  logic                   land_q;
  logic       [CTX_W-1:0] ctx_q;
  ovsf_t                  chips_q;
  jump_plan_t             plan_a_q;
  jump_plan_t             plan_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      land_q <= 1'b0;
      ctx_q  <= '0;
    end else begin
      land_q <= start_i;
      if (start_i) ctx_q <= ctx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      chips_q  <= chips_i;
      plan_a_q <= plan(poly_a_i, fib_a_i, jump_a_i);
      plan_b_q <= plan(poly_b_i, fib_b_i, jump_b_i);
    end
  end

  // ==========================================================================
  // Landing
  // ==========================================================================
  function automatic lfsr_t apply(input jump_plan_t p, input lfsr_t state);
    lfsr_t in;
    lfsr_t out;
    if (p.hold) return state;
    in = p.fib ? (state << p.shift) : state;
    for (int unsigned r = 0; r < LFSR_W; r++) out[r] = ^(p.rows[r] & in);
    return p.fib ? out : (out >> p.shift);
  endfunction

  assign land_o     = land_q;
  assign land_ctx_o = ctx_q;
  assign state_a_o  = apply(plan_a_q, next_a_i);
  assign state_b_o  = apply(plan_b_q, next_b_i);
  assign chips_o    = chips_q;

endmodule
