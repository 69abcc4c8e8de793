// ============================================================================
// mbp_dfe_resamp.sv  Fractional cubic resampler of one channel
// ============================================================================

module mbp_dfe_resamp
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Configuration
    input logic        enable_i,
    input logic [31:0] step_i,
    input logic [31:0] tau0_i,

    // Filter outputs
    input logic                in_valid_i,
    input logic [SAMPLE_W-1:0] in_data_i,

    // Outputs
    output logic                start_o,
    output logic                busy_o,
    output logic                out_valid_o,
    output logic [SAMPLE_W-1:0] out_data_o,

    // Time of the next output
    output logic [31:0] time_int_o,
    output logic [31:0] time_frac_o
);

  localparam int unsigned TIME_W = 32;
  localparam int unsigned MU_W = RS_MU_W;
  localparam int unsigned SCALE_W = RS_SCALE_W;
  localparam int unsigned DIFF_W = 20;
  localparam int unsigned OPERAND_W = RS_OPERAND_W;
  localparam int unsigned LOW_W = 10;
  localparam int unsigned HIGH_W = SCALE_W - LOW_W;
  localparam int unsigned LOW_PROD_W = OPERAND_W + LOW_W;
  localparam int unsigned HIGH_PROD_W = OPERAND_W + HIGH_W;
  localparam int unsigned HORNER_SHIFT = MU_W;
  localparam int unsigned FINAL_SHIFT = MU_W + 3;
  localparam int unsigned QUOTIENT_W = 20;
  localparam int unsigned WIDE_W = 42;
  localparam int unsigned FIRST_STAGES = 8;
  localparam int unsigned SECOND_STAGES = 11;
  localparam int unsigned NUM_PARTS = 2;

  typedef logic signed [IQ_W-1:0] part_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic [MU_W-1:0] mu_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic signed [LOW_PROD_W-1:0] low_prod_t;
  typedef logic signed [HIGH_PROD_W-1:0] high_prod_t;
  typedef logic signed [QUOTIENT_W-1:0] quotient_t;
  typedef logic [WIDE_W-1:0] wide_t;

  // ==========================================================================
  // Adders
  // ==========================================================================

  // Synthesis makes a plain + into a ripple chain, so the wide sums use this
  // parallel-prefix form and the unused upper bits are trimmed
  function automatic wide_t wide_add(input wide_t a, input wide_t b);
    wide_t half_sum;
    wide_t generate_bits;
    wide_t propagate_bits;
    wide_t generate_prev;
    wide_t propagate_prev;
    half_sum       = a ^ b;
    generate_bits  = a & b;
    propagate_bits = half_sum;
    for (int distance = 1; distance < WIDE_W; distance = distance * 2) begin
      generate_prev  = generate_bits;
      propagate_prev = propagate_bits;
      for (int i = distance; i < WIDE_W; i++) begin
        generate_bits[i]  = generate_prev[i] | (propagate_prev[i] & generate_prev[i-distance]);
        propagate_bits[i] = propagate_prev[i] & propagate_prev[i-distance];
      end
    end
    return half_sum ^ {generate_bits[WIDE_W-2:0], 1'b0};
  endfunction

  function automatic wide_t add_three(input wide_t a, input wide_t b, input wide_t c);
    wide_t sum_bits;
    wide_t carry_bits;
    sum_bits   = a ^ b ^ c;
    carry_bits = ((a & b) | (a & c) | (b & c)) << 1;
    return wide_add(sum_bits, carry_bits);
  endfunction

  // Signed operand by an unsigned half of the multiplier, one row a bit
  function automatic acc_t half_product(input operand_t operand, input logic [LOW_W-1:0] half);
    rs_rows_t rows;
    rows = '0;
    for (int row = 0; row < LOW_W; row++) begin
      rows[row] = half[row] ? ACC_W'(operand) << row : '0;
    end
    return rs_sum_rows(rows);
  endfunction

  function automatic diff_t triple(input diff_t value);
    return value + (value <<< 1);
  endfunction

  // ==========================================================================
  // Filter outputs taken
  // ==========================================================================
  logic arrive;

  assign arrive = in_valid_i && enable_i && !clear_i;

  // ==========================================================================
  // Time bookkeeping
  // ==========================================================================

  // remaining_q counts the filter outputs still to arrive before the one that
  // completes the next output, so that one arrives when it reads 0
  logic [       1:0] remaining_q;
  logic [TIME_W-1:0] time_int_q;
  logic [TIME_W-1:0] time_frac_q;
  logic [  TIME_W:0] ratio;
  logic [TIME_W+1:0] after_one;
  logic [TIME_W-1:0] after_two;
  logic [TIME_W-1:0] int_plus_one;
  logic [TIME_W-1:0] int_plus_two;
  logic [       1:0] carry_one;
  logic              launch;
  logic              launch_two;

  // r = 1/2 + step / 2^32, so adding 2^31 flips bit 31 and carries its old value
  assign ratio        = {step_i[31], !step_i[31], step_i[30:0]};
  assign after_one    = (TIME_W + 2)'(wide_add(WIDE_W'(time_frac_q), WIDE_W'(ratio)));
  assign after_two    = TIME_W'(wide_add(WIDE_W'(time_frac_q), WIDE_W'({ratio, 1'b0})));
  assign int_plus_one = TIME_W'(wide_add(WIDE_W'(time_int_q), WIDE_W'(1)));
  assign int_plus_two = TIME_W'(wide_add(WIDE_W'(time_int_q), WIDE_W'(2)));
  assign carry_one    = after_one[TIME_W+:2];
  assign launch       = arrive && (remaining_q == 2'd0);
  assign launch_two   = launch && (carry_one == 2'd0);

  // With one output as with two, the integer part gains 1 + carry_one[1] and
  // the count restarts at carry_one[1], so only the fraction waits for the
  // whole carry
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || !enable_i) begin
      remaining_q <= 2'd2;
      time_int_q  <= '0;
      time_frac_q <= tau0_i;
    end else if (launch) begin
      remaining_q <= {1'b0, carry_one[1]};
      time_int_q  <= carry_one[1] ? int_plus_two : int_plus_one;
      time_frac_q <= (carry_one == 2'd0) ? after_two : after_one[TIME_W-1:0];
    end else if (arrive) begin
      remaining_q <= remaining_q - 2'd1;
    end
  end

  // The reset values show from the first cycle of a reset
  logic idle;

  assign idle        = clear_i || !enable_i;
  assign time_int_o  = idle ? '0 : time_int_q;
  assign time_frac_o = clear_i ? tau0_i : enable_i ? time_frac_q : tau0_i;

  // ==========================================================================
  // Stage tokens
  // ==========================================================================

  // first_q[j] and second_q[j] mark cycle f+1+j of the first and second
  // output of a filter output taken in cycle f
  logic [ FIRST_STAGES-1:0] first_q;
  logic [SECOND_STAGES-1:0] second_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      first_q  <= '0;
      second_q <= '0;
    end else begin
      first_q  <= {first_q[FIRST_STAGES-2:0], launch};
      second_q <= {second_q[SECOND_STAGES-2:0], launch_two};
    end
  end

  // Products of the first output run in f+1, f+3 and f+5, and of the second
  // in f+2, f+4 and f+6, so a filter output holds the multipliers for six
  // cycles and any spacing of six or more keeps them apart. The second result
  // then waits in the output register until its ready cycle f+11.
  logic finish_linear;
  logic load_first_mu;
  logic load_second_mu;
  logic move_second_mu;
  logic load_scale;
  logic load_horner;
  logic multiply;
  logic add_quadratic;
  logic add_linear;
  logic add_final;
  logic round;

  assign finish_linear = first_q[0];
  assign load_first_mu = first_q[1];
  assign load_second_mu = second_q[0] || second_q[2];
  assign move_second_mu = second_q[1];
  assign load_scale = first_q[3] || second_q[4];
  assign load_horner = first_q[1] || second_q[2] || first_q[3] || second_q[4];
  assign add_quadratic = first_q[1] || second_q[2];
  assign add_linear = first_q[3] || second_q[4];
  assign add_final = first_q[5] || second_q[6];
  assign round = first_q[6] || second_q[7];

  assign multiply = |{first_q[0], first_q[2], first_q[4], second_q[1], second_q[3], second_q[5]};

  // A reset drops the outputs in flight from its first cycle
  assign start_o = !clear_i && (first_q[0] || second_q[3]);
  assign busy_o = !clear_i && ((|first_q) || (|second_q[SECOND_STAGES-1:3]));
  assign out_valid_o = !clear_i && (first_q[FIRST_STAGES-1] || second_q[SECOND_STAGES-1]);

  // ==========================================================================
  // Fractional delays and scales
  // ==========================================================================
  mu_t            mu_q;
  mu_t            second_mu_q;
  rs_scale_part_t scale_part_q;
  scale_t         scale_q;

  // mu_q holds the first output's fraction up to f+2 and the second's from
  // f+3, so the scale needs no select. second_mu_q loads on every launch to
  // keep the step add off its enable.
  always_ff @(posedge clk_i) begin
    if (launch) begin
      mu_q        <= time_frac_q[TIME_W-1-:MU_W];
      second_mu_q <= after_one[TIME_W-1-:MU_W];
    end else if (move_second_mu) begin
      mu_q <= second_mu_q;
    end
  end

  // scale_q trails mu_q by two cycles, so it holds the first output's scale
  // in f+4 and the second's in f+5
  always_ff @(posedge clk_i) begin
    scale_part_q <= rs_scale_part(mu_q);
    scale_q      <= rs_scale_add(scale_part_q);
  end

  // Both multipliers take the same fraction or scale
  scale_t multiplier_q;

  always_ff @(posedge clk_i) begin
    if (launch) begin
      multiplier_q <= scale_t'(time_frac_q[TIME_W-1-:MU_W]);
    end else if (load_second_mu) begin
      multiplier_q <= scale_t'(second_mu_q);
    end else if (load_first_mu) begin
      multiplier_q <= scale_t'(mu_q);
    end else if (load_scale) begin
      multiplier_q <= scale_q;
    end
  end

  // ==========================================================================
  // Delay line, differences and Horner steps, one set per part
  // ==========================================================================
  logic [NUM_PARTS-1:0][IQ_W-1:0] result;

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    localparam int unsigned LSB = p * IQ_W;

    part_t newest;
    part_t line_q [3];

    assign newest = in_data_i[LSB+:IQ_W];

    // line_q[0] holds y(n-1) for the arriving y(n), line_q[2] holds y(n-3)
    always_ff @(posedge clk_i) begin
      if (!rst_ni || clear_i) begin
        line_q[0] <= '0;
        line_q[1] <= '0;
        line_q[2] <= '0;
      end else if (arrive) begin
        line_q[0] <= newest;
        line_q[1] <= line_q[0];
        line_q[2] <= line_q[1];
      end
    end

    // Differences with a = y(i-1), b = y(i), c = y(i+1) and d = y(i+2)
    diff_t a;
    diff_t b;
    diff_t c;
    diff_t d;
    diff_t cubic_rest;
    diff_t linear_rest;
    diff_t cubic;
    diff_t quadratic;

    assign a           = diff_t'(line_q[2]);
    assign b           = diff_t'(line_q[1]);
    assign c           = diff_t'(line_q[0]);
    assign d           = diff_t'(newest);
    assign cubic_rest  = triple(b - c) - a;
    assign linear_rest = (triple(c) <<< 1) - triple(b) - (a <<< 1);
    assign cubic       = DIFF_W'(wide_add(WIDE_W'(cubic_rest), WIDE_W'(d)));
    assign quadratic   = triple(a + c - (b <<< 1));

    diff_t quadratic_q;
    diff_t linear_q;
    diff_t linear;

    // linear_q takes its -d in f+1, from line_q[0], so that the filter's
    // output logic and this add fall in separate cycles
    assign linear = DIFF_W'(wide_add(WIDE_W'(linear_q), WIDE_W'(-c)));

    always_ff @(posedge clk_i) begin
      if (launch) begin
        quadratic_q <= quadratic;
        linear_q    <= linear_rest;
      end else if (finish_linear) begin
        linear_q <= linear;
      end
    end

    // Multiplier, split at bit LOW_W of the fraction or scale
    operand_t   operand_q;
    low_prod_t  low_q;
    high_prod_t high_q;

    always_ff @(posedge clk_i) begin
      if (multiply) begin
        low_q  <= LOW_PROD_W'(half_product(operand_q, multiplier_q[LOW_W-1:0]));
        high_q <= HIGH_PROD_W'(half_product(operand_q, LOW_W'(multiplier_q[SCALE_W-1:LOW_W])));
      end
    end

    // Product and the next coefficient in one sum
    diff_t addend;
    wide_t horner;

    assign addend = add_quadratic ? quadratic_q : add_linear ? linear_q : '0;
    assign horner = add_three(
        WIDE_W'(high_q) <<< LOW_W, WIDE_W'(low_q), WIDE_W'(addend) <<< HORNER_SHIFT
    );

    // d3 stays in operand_q through f+2 for the second output's product
    always_ff @(posedge clk_i) begin
      if (launch) begin
        operand_q <= operand_t'(cubic);
      end else if (load_horner) begin
        operand_q <= horner[HORNER_SHIFT+:OPERAND_W];
      end
    end

    // Quotient and rounding bits of the last product
    quotient_t quotient_q;
    logic      half_q;
    logic      sticky_q;
    part_t     center_q;

    always_ff @(posedge clk_i) begin
      if (add_final) begin
        quotient_q <= horner[FINAL_SHIFT+:QUOTIENT_W];
        half_q     <= horner[FINAL_SHIFT-1];
        sticky_q   <= |horner[FINAL_SHIFT-2:0];
      end
    end

    // y(i) sits in line_q[2] until the next filter output, at least six
    // cycles after this one, so it is copied in the cycle before rounding
    always_ff @(posedge clk_i) begin
      if (first_q[5]) begin
        center_q <= line_q[2];
      end
    end

    // Convergent rounding, add of b and saturation
    localparam logic signed [QUOTIENT_W:0] PART_MAX = (QUOTIENT_W + 1)'(2 ** (IQ_W - 1) - 1);
    localparam logic signed [QUOTIENT_W:0] PART_MIN = -(QUOTIENT_W + 1)'(2 ** (IQ_W - 1));

    logic                       round_up;
    logic signed [QUOTIENT_W:0] level;
    logic        [    IQ_W-1:0] saturated;
    logic        [    IQ_W-1:0] result_q;

    assign round_up = half_q && (sticky_q || quotient_q[0]);
    assign level = (QUOTIENT_W + 1)'(add_three(
        WIDE_W'(center_q), WIDE_W'(quotient_q), WIDE_W'(round_up)
    ));

    always_comb begin
      if (level > PART_MAX) begin
        saturated = IQ_W'(PART_MAX);
      end else if (level < PART_MIN) begin
        saturated = IQ_W'(PART_MIN);
      end else begin
        saturated = level[IQ_W-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (round) begin
        result_q <= saturated;
      end
    end

    assign result[p] = result_q;
  end

  assign out_data_o = {result[1], result[0]};

endmodule
