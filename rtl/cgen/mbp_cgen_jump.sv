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
    output logic  [     NUM_CTX-1:0] land_sel_o,
    input  lfsr_t [     NUM_CTX-1:0] state_a_i,
    input  lfsr_t [     NUM_CTX-1:0] state_b_i,
    output lfsr_t                    state_a_o,
    output lfsr_t                    state_b_o,
    output ovsf_t                    chips_o
);

  localparam int WIDTH = LFSR_W;

  typedef struct packed {
    series_t tops;
    lfsr_t   jump;
    lfsr_t   q;
    lfsr_t   low;
    logic    fib;
    logic    hold;
  } jump_plan_t;

  // ==========================================================================
  // Write cycle
  // ==========================================================================

  // J is aligned with bit d-1 at the top only in the next cycle, which keeps
  // the shift off the path from the register bus.
  typedef struct packed {
    shift_t  shift;
    lfsr_t   jump;
    lfsr_t   q;
    lfsr_t   low;
    logic    fib;
    logic    hold;
    series_t series;
  } jump_prep_t;

  function automatic jump_prep_t prepare(input jump_src_t src, input lfsr_t jump);
    jump_prep_t result;
    result.shift  = src.shift;
    result.jump   = jump & src.low;
    result.q      = low_part(src.poly, src.low);
    result.low    = src.low;
    result.fib    = src.fib;
    result.hold   = !src.low[0];
    result.series = src.series;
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

  // ==========================================================================
  // Top bits of the rows G(r) = x^r J mod p, in the next cycle
  // ==========================================================================

  // Row r+1 is row r shifted, plus q when the top bit of row r was set, so
  // the top bits obey t(r) = J(24-r) + sum of q(25-k) t(r-k) and their series
  // is J's times the inverse series. A series written in the cycle before the
  // jump arrives now. Both products are formed, so the pick stays off them.
  function automatic jump_plan_t plan(input jump_prep_t prep, input logic series_late,
                                      input series_t late_series);
    jump_plan_t result;
    lfsr_t      jump_top;
    series_t    jump_series;
    jump_top = prep.jump << prep.shift;
    for (int r = 0; r < SERIES_W; r++) begin
      jump_series[r] = (WIDTH - 1 - r >= 0) ? jump_top[WIDTH-1-r] : 1'b0;
    end
    result.tops = series_late ? series_mul(jump_series, late_series) :
        series_mul(jump_series, prep.series);
    result.jump = prep.jump;
    result.q = prep.q;
    result.low = prep.low;
    result.fib = prep.fib;
    result.hold = prep.hold;
    return result;
  endfunction

  // Separate copies of the landing select drive the contexts' jump strobes
  // and the state picks, one per LFSR and group of PICK_BITS state bits. This
  // keeps the select's fanout out of the path into the landing sums. The
  // copies carry keep because synthesis otherwise joins equal registers.
  logic       [NUM_CTX-1:0] land_sel_d;
  logic       [NUM_CTX-1:0] land_sel_q;
  (* keep *)pick_t                    pick_a_q;
  (* keep *)pick_t                    pick_b_q;
  ovsf_t                    land_chips_q;
  jump_plan_t               plan_a_q;
  jump_plan_t               plan_b_q;

  assign land_sel_d = plan_valid_q ? (NUM_CTX'(1) << plan_ctx_q) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      land_sel_q <= '0;
      pick_a_q   <= '0;
      pick_b_q   <= '0;
    end else begin
      land_sel_q <= land_sel_d;
      pick_a_q   <= {PICK_GROUPS{land_sel_d}};
      pick_b_q   <= {PICK_GROUPS{land_sel_d}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan_valid_q) begin
      land_chips_q <= plan_chips_q;
      plan_a_q     <= plan(prep_a_q, series_late_a_q, late_series_i);
      plan_b_q     <= plan(prep_b_q, series_late_b_q, late_series_i);
    end
  end

  // ==========================================================================
  // Landing
  // ==========================================================================

  // With bit d-1 at the top, row r is G(r) = (J << r) + sum over k < r of
  // t(k) (q << (r-1-k)), each term cut to 25 bits. Advancing by c chips and
  // jumping commute, and both together take the rows G(i+c). The rows are
  // never formed. The state is correlated with J, q and the top bits
  // directly, which leaves sums of products and no chain. Shifting J, q and
  // the state alike by the alignment changes none of these sums, so the
  // landing works unaligned.
  localparam int unsigned SUMS = LFSR_W + CHIPS_PER_STEP;

  typedef logic [SUMS-1:0] sums_t;

  typedef struct packed {
    series_t tops;
    lfsr_t   jump;
    lfsr_t   q;
    lfsr_t   low;
  } land_op_t;

  // Fibonacci bit r is the parity of row r+c with the state
  function automatic lfsr_t land_fibonacci(
      input land_op_t plan_in, input logic [STEP_COUNT_W-1:0] chips, input lfsr_t state);
    lfsr_t   kept;
    sums_t   with_jump;
    series_t with_q;
    series_t terms;
    sums_t   whole;
    lfsr_t   out;
    kept = state & plan_in.low;
    for (int r = 0; r < SUMS; r++) with_jump[r] = parity_lfsr(plan_in.jump & (kept >> r));
    for (int m = 0; m < SERIES_W; m++) with_q[m] = parity_lfsr(plan_in.q & (kept >> m));
    for (int r = 0; r < SUMS; r++) begin
      terms = '0;
      for (int k = 0; k < r; k++) terms[k] = plan_in.tops[k] && with_q[r-1-k];
      whole[r] = with_jump[r] ^ parity(PARITY_W'(terms));
    end
    for (int r = 0; r < WIDTH; r++) begin
      out[r] = whole[r];
      for (int c = 1; c <= int'(CHIPS_PER_STEP); c++) begin
        if (chips == STEP_COUNT_W'(c)) out[r] = whole[r+c];
      end
    end
    return out & plan_in.low;
  endfunction

  // A Galois state sums rows i+c over its set bits i below d
  function automatic lfsr_t land_galois(input land_op_t plan_in,
                                        input logic [STEP_COUNT_W-1:0] chips, input lfsr_t state);
    localparam int LAG_LO = -int'(CHIPS_PER_STEP) + 1;
    lfsr_t                    kept;
    lfsr_t                    with_jump;
    logic    [WIDTH-LAG_LO:0] with_tops;
    lfsr_t                    picked;
    lfsr_t                    picked_jump;
    series_t                  terms;
    lfsr_t                    out;
    kept = state & plan_in.low;

    // Product of the state with J, and its correlation with the top bits
    for (int n = 0; n < WIDTH; n++) begin
      terms = '0;
      for (int i = 0; i <= n; i++) terms[i] = kept[i] && plan_in.jump[n-i];
      with_jump[n] = parity(PARITY_W'(terms));
    end
    for (int n = LAG_LO; n <= WIDTH; n++) begin
      terms = '0;
      for (int k = 0; k < SERIES_W; k++) begin
        if (n + k >= 0 && n + k < WIDTH) terms[k] = kept[n+k] && plan_in.tops[k];
      end
      with_tops[n-LAG_LO] = parity(PARITY_W'(terms));
    end

    // The step's count moves both by c
    for (int b = 0; b < WIDTH; b++) begin
      picked[b]      = with_tops[b+1-LAG_LO];
      picked_jump[b] = with_jump[b];
      for (int c = 1; c <= int'(CHIPS_PER_STEP); c++) begin
        if (chips == STEP_COUNT_W'(c)) begin
          picked[b]      = with_tops[b+1-c-LAG_LO];
          picked_jump[b] = (b - c >= 0) ? with_jump[b-c] : 1'b0;
        end
      end
    end
    for (int b = 0; b < WIDTH; b++) begin
      terms = '0;
      for (int m = 0; m <= b; m++) terms[m] = picked[m] && plan_in.q[b-m];
      out[b] = picked_jump[b] ^ parity(PARITY_W'(terms));
    end
    return out & plan_in.low;
  endfunction

  function automatic lfsr_t land(input jump_plan_t plan_in, input logic [STEP_COUNT_W-1:0] chips,
                                 input lfsr_t state);
    land_op_t operand;
    operand.tops = plan_in.tops;
    operand.jump = plan_in.jump;
    operand.q    = plan_in.q;
    operand.low  = plan_in.low;
    if (plan_in.hold) return state;
    return plan_in.fib ? land_fibonacci(operand, chips, state) : land_galois(operand, chips, state);
  endfunction

  // Landing context's state, one AND-OR per group
  function automatic lfsr_t pick_state(input pick_t pick, input lfsr_t [NUM_CTX-1:0] states);
    lfsr_t result;
    result = '0;
    for (int b = 0; b < WIDTH; b++) begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        result[b] = result[b] | (states[c][b] & pick[b/int'(PICK_BITS)][c]);
      end
    end
    return result;
  endfunction

  logic  [STEP_COUNT_W-1:0] step_chips;
  lfsr_t                    from_a;
  lfsr_t                    from_b;

  assign step_chips = advance_i ? count_i : '0;
  assign from_a     = pick_state(pick_a_q, state_a_i);
  assign from_b     = pick_state(pick_b_q, state_b_i);
  assign land_sel_o = land_sel_q;
  assign state_a_o  = land(plan_a_q, step_chips, from_a);
  assign state_b_o  = land(plan_b_q, step_chips, from_b);
  assign chips_o    = land_chips_q;

endmodule
