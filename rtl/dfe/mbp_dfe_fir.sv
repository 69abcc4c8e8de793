// ============================================================================
// mbp_dfe_fir.sv  Symmetric decimating FIR of one channel
// ============================================================================

module mbp_dfe_fir
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Input taken from the input FIFO
    input logic                shift_i,
    input logic                start_i,
    input logic [SAMPLE_W-1:0] sample_i,

    // Configuration
    input logic      [TAPS_W-1:0] taps_i,
    input coef_set_t              coefs_i,

    // Result
    output logic                busy_o,
    output logic                pending_o,
    output logic                valid_o,
    output logic [SAMPLE_W-1:0] result_o
);

  localparam int unsigned NEW_TAPS = NUM_COEFS;
  localparam int unsigned OLD_TAPS = FIR_MAX_TAPS;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // ==========================================================================
  // Delay lines
  // ==========================================================================

  // The newest line holds x(n - i) at i. The new sample enters the oldest line
  // at OLD_TAPS - taps, so x(n - taps + 1) always sits at its last entry and
  // both halves of a tap pair are found at fixed positions.
  logic [SAMPLE_W-1:0] newest_q   [NEW_TAPS];
  logic [SAMPLE_W-1:0] newest_next[NEW_TAPS];
  logic [SAMPLE_W-1:0] oldest_q   [OLD_TAPS];
  logic [SAMPLE_W-1:0] oldest_next[OLD_TAPS];
  logic [  TAPS_W-1:0] entry;

  assign entry = TAPS_W'(OLD_TAPS) - taps_i;

  assign newest_next[0] = shift_i ? sample_i : newest_q[0];

  for (genvar i = 1; i < NEW_TAPS; i++) begin : g_newest
    assign newest_next[i] = shift_i ? newest_q[i-1] : newest_q[i];
  end

  for (genvar i = 0; i < OLD_TAPS; i++) begin : g_oldest
    logic [SAMPLE_W-1:0] shifted;

    if (i == 0) begin : g_first
      assign shifted = '0;
    end else begin : g_later
      assign shifted = oldest_q[i-1];
    end

    assign oldest_next[i] = !shift_i ? oldest_q[i] : (entry == TAPS_W'(i)) ? sample_i : shifted;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      for (int i = 0; i < NEW_TAPS; i++) begin
        newest_q[i] <= '0;
      end
      for (int i = 0; i < OLD_TAPS; i++) begin
        oldest_q[i] <= '0;
      end
    end else begin
      newest_q <= newest_next;
      oldest_q <= oldest_next;
    end
  end

  // ==========================================================================
  // Slot sequence
  // ==========================================================================

  // Slot 0 runs in the cycle the completing input is taken and reads the line
  // as it will be after the shift. Slots 1 to 5 follow while the filter is busy.
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_SLOTS - 1);

  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot;
  logic              active;
  logic [TAPS_W-1:0] half_taps;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      slot_q <= '0;
    end else if (start_i) begin
      slot_q <= SLOT_W'(1);
    end else if (slot_q == LAST_SLOT) begin
      slot_q <= '0;
    end else if (slot_q != '0) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // An idle filter sits in slot 0, so the selects need no term of start_i
  assign busy_o    = slot_q != '0;
  assign active    = start_i || busy_o;
  assign slot      = slot_q;
  assign half_taps = TAPS_W'((taps_i + 1'b1) >> 1);

  // ==========================================================================
  // Pair select and pre-add
  // ==========================================================================
  logic [FIR_MULTS-1:0]                 use_pair;
  logic [FIR_MULTS-1:0]                 a_valid_q;
  logic                                 a_active_q;
  logic                                 a_first_q;
  logic                                 a_last_q;
  pre_t [FIR_MULTS-1:0]                 pre_i_q;
  pre_t [FIR_MULTS-1:0]                 pre_q_q;
  logic [FIR_MULTS-1:0][FIR_COEF_W-1:0] coef_q;

  for (genvar m = 0; m < FIR_MULTS; m++) begin : g_select
    logic                  single;
    logic [  SAMPLE_W-1:0] near;
    logic [  SAMPLE_W-1:0] far;
    logic [FIR_COEF_W-1:0] coef;

    // Pair use and the middle tap per slot depend on the tap count alone
    logic [ NUM_SLOTS-1:0] pair_used;
    logic [ NUM_SLOTS-1:0] pair_single;
    logic [ NUM_SLOTS-1:0] slot_hot;

    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
      localparam int unsigned PAIR = FIR_MULTS * s + m;

      assign slot_hot[s]    = slot == SLOT_W'(s);
      assign pair_used[s]   = (PAIR < NUM_COEFS) && (TAPS_W'(PAIR) < half_taps);
      assign pair_single[s] = TAPS_W'(2 * PAIR + 1) == taps_i;
    end

    assign use_pair[m] = active && |(slot_hot & pair_used);
    assign single      = |(slot_hot & pair_single);

    always_comb begin
      near = '0;
      far  = '0;
      coef = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_hot[s] && (FIR_MULTS * s + m < NUM_COEFS)) begin
          near = newest_next[FIR_MULTS*s+m];
          far  = oldest_next[OLD_TAPS-1-FIR_MULTS*s-m];
          coef = coefs_i[FIR_MULTS*s+m];
        end
      end
      if (single) begin
        far = '0;
      end
    end

    // Idle multipliers hold their operands
    logic signed [IQ_W-1:0] near_i;
    logic signed [IQ_W-1:0] near_q;
    logic signed [IQ_W-1:0] far_i;
    logic signed [IQ_W-1:0] far_q;

    assign near_i = near[SAMPLE_W-1-:IQ_W];
    assign near_q = near[IQ_W-1:0];
    assign far_i  = far[SAMPLE_W-1-:IQ_W];
    assign far_q  = far[IQ_W-1:0];

    always_ff @(posedge clk_i) begin
      if (use_pair[m]) begin
        pre_i_q[m] <= pre_t'(near_i) + pre_t'(far_i);
        pre_q_q[m] <= pre_t'(near_q) + pre_t'(far_q);
        coef_q[m]  <= coef;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      a_valid_q  <= '0;
      a_active_q <= 1'b0;
      a_first_q  <= 1'b0;
      a_last_q   <= 1'b0;
    end else begin
      a_valid_q  <= use_pair;
      a_active_q <= active;
      a_first_q  <= start_i;
      a_last_q   <= active && (slot == LAST_SLOT);
    end
  end

  // ==========================================================================
  // Multipliers, split at bit LOW_W of the pre-added operand
  // ==========================================================================
  localparam int unsigned LOW_W = 9;
  localparam int unsigned HIGH_W = PRE_W - LOW_W;
  localparam int unsigned LOW_PROD_W = FIR_COEF_W + LOW_W + 1;
  localparam int unsigned HIGH_PROD_W = FIR_COEF_W + HIGH_W;

  typedef logic signed [LOW_PROD_W-1:0] low_prod_t;
  typedef logic signed [HIGH_PROD_W-1:0] high_prod_t;

  logic       [FIR_MULTS-1:0] b_valid_q;
  logic                       b_active_q;
  logic                       b_first_q;
  logic                       b_last_q;
  low_prod_t  [FIR_MULTS-1:0] low_i_q;
  low_prod_t  [FIR_MULTS-1:0] low_q_q;
  high_prod_t [FIR_MULTS-1:0] high_i_q;
  high_prod_t [FIR_MULTS-1:0] high_q_q;

  for (genvar m = 0; m < FIR_MULTS; m++) begin : g_mult
    always_ff @(posedge clk_i) begin
      if (a_valid_q[m]) begin
        low_i_q[m]  <= $signed(coef_q[m]) * $signed({1'b0, pre_i_q[m][LOW_W-1:0]});
        low_q_q[m]  <= $signed(coef_q[m]) * $signed({1'b0, pre_q_q[m][LOW_W-1:0]});
        high_i_q[m] <= $signed(coef_q[m]) * $signed(pre_i_q[m][PRE_W-1:LOW_W]);
        high_q_q[m] <= $signed(coef_q[m]) * $signed(pre_q_q[m][PRE_W-1:LOW_W]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      b_valid_q  <= '0;
      b_active_q <= 1'b0;
      b_first_q  <= 1'b0;
      b_last_q   <= 1'b0;
    end else begin
      b_valid_q  <= a_valid_q;
      b_active_q <= a_active_q;
      b_first_q  <= a_first_q;
      b_last_q   <= a_active_q && a_last_q;
    end
  end

  // ==========================================================================
  // Products
  // ==========================================================================
  logic  [FIR_MULTS-1:0] c_valid_q;
  logic                  c_active_q;
  logic                  c_first_q;
  logic                  c_last_q;
  prod_t [FIR_MULTS-1:0] prod_i_q;
  prod_t [FIR_MULTS-1:0] prod_q_q;

  for (genvar m = 0; m < FIR_MULTS; m++) begin : g_prod
    always_ff @(posedge clk_i) begin
      if (b_valid_q[m]) begin
        prod_i_q[m] <= (prod_t'(high_i_q[m]) <<< LOW_W) + prod_t'(low_i_q[m]);
        prod_q_q[m] <= (prod_t'(high_q_q[m]) <<< LOW_W) + prod_t'(low_q_q[m]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      c_valid_q  <= '0;
      c_active_q <= 1'b0;
      c_first_q  <= 1'b0;
      c_last_q   <= 1'b0;
    end else begin
      c_valid_q  <= b_valid_q;
      c_active_q <= b_active_q;
      c_first_q  <= b_first_q;
      c_last_q   <= b_last_q;
    end
  end

  // ==========================================================================
  // Accumulators, one per multiplier
  // ==========================================================================
  acc_t [FIR_MULTS-1:0] acc_i_q;
  acc_t [FIR_MULTS-1:0] acc_q_q;
  logic                 d_last_q;

  // The first slot loads the product, so the adder sees no select ahead of it
  for (genvar m = 0; m < FIR_MULTS; m++) begin : g_acc
    acc_t term_i;
    acc_t term_q;

    assign term_i = c_valid_q[m] ? acc_t'(prod_i_q[m]) : '0;
    assign term_q = c_valid_q[m] ? acc_t'(prod_q_q[m]) : '0;

    always_ff @(posedge clk_i) begin
      if (c_active_q) begin
        acc_i_q[m] <= c_first_q ? term_i : acc_add(acc_i_q[m], term_i);
        acc_q_q[m] <= c_first_q ? term_q : acc_add(acc_q_q[m], term_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      d_last_q <= 1'b0;
    end else begin
      d_last_q <= c_last_q;
    end
  end

  // ==========================================================================
  // Final sum through a carry-save tree
  // ==========================================================================
  typedef struct packed {
    acc_t sum;
    acc_t carry;
  } csa_t;

  function automatic csa_t compress(input acc_t a, input acc_t b, input acc_t c);
    csa_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic acc_t sum_six(input acc_t [FIR_MULTS-1:0] terms);
    csa_t first;
    csa_t second;
    csa_t third;
    csa_t last;
    first  = compress(terms[0], terms[1], terms[2]);
    second = compress(terms[3], terms[4], terms[5]);
    third  = compress(first.sum, first.carry, second.sum);
    last   = compress(third.sum, third.carry, second.carry);
    return acc_add(last.sum, last.carry);
  endfunction

  acc_t sum_i_q;
  acc_t sum_q_q;
  logic e_valid_q;

  always_ff @(posedge clk_i) begin
    if (d_last_q) begin
      sum_i_q <= sum_six(acc_i_q);
      sum_q_q <= sum_six(acc_q_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_last_q;
    end
  end

  // ==========================================================================
  // Convergent rounding and saturation
  // ==========================================================================

  // The result is left unregistered so that it reaches the crossbar in the
  // cycle after the sum, which the latency of 11 cycles requires
  localparam int unsigned FLOOR_W = ACC_W - FRAC_W;

  localparam logic signed [FLOOR_W-1:0] FLOOR_MAX = FLOOR_W'(2 ** (IQ_W - 1) - 1);
  localparam logic signed [FLOOR_W-1:0] FLOOR_MIN = -FLOOR_W'(2 ** (IQ_W - 1));

  // The limits are compared on the floor part, beside the increment, so the
  // carry of the increment stays off the saturation select
  function automatic logic [IQ_W-1:0] round_sat(input acc_t sum);
    logic signed [FLOOR_W-1:0] floor_part;
    logic                      round_up;
    logic                      above;
    logic                      below;
    floor_part = sum[ACC_W-1:FRAC_W];
    round_up   = sum[FRAC_W-1] && ((|sum[FRAC_W-2:0]) || sum[FRAC_W]);
    above      = (floor_part > FLOOR_MAX) || ((floor_part == FLOOR_MAX) && round_up);
    below      = (floor_part < FLOOR_MIN - 1) || ((floor_part == FLOOR_MIN - 1) && !round_up);
    if (above) begin
      return IQ_W'(FLOOR_MAX);
    end else if (below) begin
      return IQ_W'(FLOOR_MIN);
    end
    return floor_part[IQ_W-1:0] + IQ_W'(round_up);
  endfunction

  // An output in flight from the cycle after its start to its valid cycle
  assign pending_o = a_active_q || b_last_q || c_last_q || d_last_q || e_valid_q;
  assign valid_o   = e_valid_q;
  assign result_o  = {round_sat(sum_i_q), round_sat(sum_q_q)};

endmodule
