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
    output logic                valid_o,
    output logic [SAMPLE_W-1:0] result_o
);

  localparam int unsigned NEW_TAPS = NUM_COEFS;
  localparam int unsigned OLD_TAPS = FIR_MAX_TAPS;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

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

  always_comb begin
    for (int i = 0; i < NEW_TAPS; i++) begin
      newest_next[i] = newest_q[i];
      if (shift_i) begin
        newest_next[i] = (i == 0) ? sample_i : newest_q[(i>0)?i-1 : 0];
      end
    end
    for (int i = 0; i < OLD_TAPS; i++) begin
      oldest_next[i] = oldest_q[i];
      if (shift_i) begin
        if (entry == TAPS_W'(i)) begin
          oldest_next[i] = sample_i;
        end else begin
          oldest_next[i] = (i == 0) ? '0 : oldest_q[(i>0)?i-1 : 0];
        end
      end
    end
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

  assign busy_o    = slot_q != '0;
  assign active    = start_i || busy_o;
  assign slot      = start_i ? '0 : slot_q;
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
    logic [    PAIR_W-1:0] pair;
    logic                  single;
    logic [  SAMPLE_W-1:0] near;
    logic [  SAMPLE_W-1:0] far;
    logic [FIR_COEF_W-1:0] coef;

    assign pair = PAIR_W'(FIR_MULTS) * PAIR_W'(slot) + PAIR_W'(m);
    assign use_pair[m] = active && (TAPS_W'(pair) < half_taps) && (pair < PAIR_W'(NUM_COEFS));
    assign single = {pair, 1'b1} == TAPS_W'(taps_i);

    always_comb begin
      near = '0;
      far  = '0;
      coef = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if ((slot == SLOT_W'(s)) && (FIR_MULTS * s + m < NUM_COEFS)) begin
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
    always_ff @(posedge clk_i) begin
      if (use_pair[m]) begin
        pre_i_q[m] <= pre_t'($signed(
            near[SAMPLE_W-1-:IQ_W]
        )) + pre_t'($signed(
            far[SAMPLE_W-1-:IQ_W]
        ));
        pre_q_q[m] <= pre_t'($signed(near[IQ_W-1:0])) + pre_t'($signed(far[IQ_W-1:0]));
        coef_q[m] <= coef;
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
  // Multipliers
  // ==========================================================================
  logic  [FIR_MULTS-1:0] b_valid_q;
  logic                  b_active_q;
  logic                  b_first_q;
  logic                  b_last_q;
  prod_t [FIR_MULTS-1:0] prod_i_q;
  prod_t [FIR_MULTS-1:0] prod_q_q;

  for (genvar m = 0; m < FIR_MULTS; m++) begin : g_mult
    always_ff @(posedge clk_i) begin
      if (a_valid_q[m]) begin
        prod_i_q[m] <= $signed(coef_q[m]) * pre_i_q[m];
        prod_q_q[m] <= $signed(coef_q[m]) * pre_q_q[m];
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
  // Accumulators, two products each per slot
  // ==========================================================================
  acc_t [NUM_ACCS-1:0] acc_i_q;
  acc_t [NUM_ACCS-1:0] acc_q_q;
  logic                c_last_q;

  for (genvar j = 0; j < NUM_ACCS; j++) begin : g_acc
    acc_t term_i [2];
    acc_t term_q [2];
    acc_t base_i;
    acc_t base_q;

    for (genvar k = 0; k < 2; k++) begin : g_term
      assign term_i[k] = b_valid_q[2*j+k] ? acc_t'(prod_i_q[2*j+k]) : '0;
      assign term_q[k] = b_valid_q[2*j+k] ? acc_t'(prod_q_q[2*j+k]) : '0;
    end

    assign base_i = b_first_q ? '0 : acc_i_q[j];
    assign base_q = b_first_q ? '0 : acc_q_q[j];

    always_ff @(posedge clk_i) begin
      if (b_active_q) begin
        acc_i_q[j] <= base_i + term_i[0] + term_i[1];
        acc_q_q[j] <= base_q + term_q[0] + term_q[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      c_last_q <= 1'b0;
    end else begin
      c_last_q <= b_last_q;
    end
  end

  // ==========================================================================
  // Final sum
  // ==========================================================================
  acc_t sum_i_q;
  acc_t sum_q_q;
  logic d_valid_q;

  always_ff @(posedge clk_i) begin
    if (c_last_q) begin
      sum_i_q <= acc_i_q[0] + acc_i_q[1] + acc_i_q[2];
      sum_q_q <= acc_q_q[0] + acc_q_q[1] + acc_q_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_last_q;
    end
  end

  // ==========================================================================
  // Convergent rounding and saturation
  // ==========================================================================
  localparam int unsigned FLOOR_W = ACC_W - FRAC_W;
  localparam logic signed [FLOOR_W:0] PART_MAX = (FLOOR_W + 1)'(2 ** (IQ_W - 1) - 1);
  localparam logic signed [FLOOR_W:0] PART_MIN = -(FLOOR_W + 1)'(2 ** (IQ_W - 1));

  function automatic logic [IQ_W-1:0] round_sat(input acc_t sum);
    logic signed [FLOOR_W-1:0] floor_part;
    logic                      round_up;
    logic signed [  FLOOR_W:0] rounded;
    floor_part = sum[ACC_W-1:FRAC_W];
    round_up   = sum[FRAC_W-1] && ((|sum[FRAC_W-2:0]) || sum[FRAC_W]);
    rounded    = (FLOOR_W + 1)'(floor_part) + (FLOOR_W + 1)'(round_up);
    if (rounded > PART_MAX) begin
      return IQ_W'(PART_MAX);
    end else if (rounded < PART_MIN) begin
      return IQ_W'(PART_MIN);
    end
    return rounded[IQ_W-1:0];
  endfunction

  logic [SAMPLE_W-1:0] result_q;
  logic                e_valid_q;

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      result_q <= {round_sat(sum_i_q), round_sat(sum_q_q)};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q;
    end
  end

  assign valid_o  = e_valid_q;
  assign result_o = result_q;

endmodule
