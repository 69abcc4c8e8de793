// ============================================================================
// mbp_dfe_pkg.sv  Front-end widths, configuration and queue entries
// ============================================================================

package mbp_dfe_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned TAPS_W = 7;
  localparam int unsigned DECIM_W = 2;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned SEG_W = 4;
  localparam int unsigned NUM_COEFS = FIR_MAX_TAPS / 2;
  localparam int unsigned COEF_IDX_W = $clog2(NUM_COEFS);
  localparam int unsigned IN_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned CHANNEL_W = $clog2(NUM_CHANNELS);
  localparam int unsigned RS_WORD_W = 32;

  // Filter arithmetic
  localparam int unsigned NUM_SLOTS = CYCLES_PER_SAMPLE;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned PRE_W = IQ_W + 1;
  localparam int unsigned PROD_W = FIR_COEF_W + PRE_W;
  localparam int unsigned ACC_W = PROD_W + 5;
  localparam int unsigned FRAC_W = FIR_COEF_W - 1;

  typedef logic [SAMPLE_INDEX_W-1:0] index_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [NUM_COEFS-1:0][FIR_COEF_W-1:0] coef_set_t;

  // ==========================================================================
  // Channel configuration, from the DFE page
  // ==========================================================================
  typedef struct packed {
    logic                 enable;
    logic                 reset;
    logic [DECIM_W-1:0]   decim_log2;
    logic [TAPS_W-1:0]    taps;
    logic [BANK_W-1:0]    first_bank;
    logic [BANK_W-1:0]    second_bank;
    logic [SEG_W-1:0]     seg_log2;
    logic [OFFSET_W-1:0]  base;
    logic                 rs_enable;
    logic [RS_WORD_W-1:0] rs_step;
    logic [RS_WORD_W-1:0] rs_tau0;
  } dfe_cfg_t;

  // DFE_CTRL and DFE_BUF fields
  localparam int unsigned BUF_FIRST_LSB = 0;
  localparam int unsigned BUF_SECOND_LSB = 4;
  localparam int unsigned BUF_SEG_LSB = 8;
  localparam int unsigned DFE_STATUS_OVERRUN = 0;
  localparam int unsigned INDEX_LO_W = 32;
  localparam int unsigned INDEX_HI_W = SAMPLE_INDEX_W - INDEX_LO_W;

  // Resampler registers of a channel page
  localparam logic [7:0] DFE_RS_CTRL = 8'hE0;
  localparam logic [7:0] DFE_RS_STEP = 8'hE4;
  localparam logic [7:0] DFE_RS_TAU0 = 8'hE8;
  localparam logic [7:0] DFE_RS_TIME_INT = 8'hEC;
  localparam logic [7:0] DFE_RS_TIME_FRAC = 8'hF0;
  localparam int unsigned RS_CTRL_ENABLE = 0;
  localparam logic [RS_WORD_W-1:0] RS_STEP_UNITY = 32'h8000_0000;

  // Group registers, which follow the channel pages
  localparam logic [3:0] DFE_GROUP_PAGE = 4'h4;
  localparam logic [7:0] DFE_GROUP_CTRL = 8'h00;
  localparam logic [7:0] DFE_GROUP_MASK = 8'h04;
  localparam logic [7:0] DFE_GROUP_STEP = 8'h08;
  localparam int unsigned GROUP_CHANNELS_LSB = 0;
  localparam int unsigned GROUP_ENABLE = 8;
  localparam int unsigned GROUP_RESET = 9;
  localparam int unsigned GROUP_WRITE_ENABLE = 12;
  localparam int unsigned GROUP_WRITE_RESET = 13;

  // ==========================================================================
  // Queue entries
  // ==========================================================================
  typedef struct packed {
    logic                completes;
    logic [SAMPLE_W-1:0] data;
  } dfe_in_t;

  typedef struct packed {
    index_t              index;
    logic [BANK_W-1:0]   bank;
    logic [OFFSET_W-1:0] offset;
    logic [SAMPLE_W-1:0] data;
  } dfe_out_t;

  // ==========================================================================
  // Accumulator adder
  // ==========================================================================

  // Synthesis makes a plain + into a ripple chain, which is too slow at this
  // width, so the filter's wide sums use this parallel-prefix form
  function automatic acc_t acc_add(input acc_t a, input acc_t b);
    logic [ACC_W-1:0] half_sum;
    logic [ACC_W-1:0] generate_bits;
    logic [ACC_W-1:0] propagate_bits;
    logic [ACC_W-1:0] generate_prev;
    logic [ACC_W-1:0] propagate_prev;
    half_sum       = a ^ b;
    generate_bits  = a & b;
    propagate_bits = half_sum;
    for (int distance = 1; distance < ACC_W; distance = distance * 2) begin
      generate_prev  = generate_bits;
      propagate_prev = propagate_bits;
      for (int i = distance; i < ACC_W; i++) begin
        generate_bits[i]  = generate_prev[i] | (propagate_prev[i] & generate_prev[i-distance]);
        propagate_bits[i] = propagate_prev[i] & propagate_prev[i-distance];
      end
    end
    return half_sum ^ {generate_bits[ACC_W-2:0], 1'b0};
  endfunction

  // ==========================================================================
  // Resampler
  // ==========================================================================
  localparam int unsigned RS_MU_W = 18;
  localparam int unsigned RS_SCALE_W = 19;
  localparam int unsigned RS_OPERAND_W = 22;
  localparam int unsigned RS_ROWS = 12;

  typedef logic [RS_ROWS-1:0][ACC_W-1:0] rs_rows_t;

  // floor(4 mu / 3) is mu * (2^21 + 1) / 3 / 2^19 for every 18-bit mu, and
  // the factor (2^21 + 1) / 3 has ones at these bits
  localparam int unsigned RS_SCALE_SHIFT = 19;
  localparam int unsigned RS_SCALE_TERMS = 11;
  localparam int unsigned RS_SCALE_BITS[RS_SCALE_TERMS] = '{0, 1, 3, 5, 7, 9, 11, 13, 15, 17, 19};

  typedef struct packed {
    acc_t sum_row;
    acc_t carry_row;
  } rs_pair_t;

  // Twelve rows through five levels of carry-save adders
  function automatic rs_pair_t rs_reduce_rows(input rs_rows_t rows);
    rs_rows_t level;
    rs_rows_t next;
    acc_t     first;
    acc_t     second;
    acc_t     third;
    level = rows;
    for (int stage = 0; stage < 5; stage++) begin
      next = '0;
      for (int group = 0; group < RS_ROWS / 3; group++) begin
        first           = level[3*group];
        second          = level[3*group+1];
        third           = level[3*group+2];
        next[2*group]   = first ^ second ^ third;
        next[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      level = next;
    end
    return '{sum_row: level[0], carry_row: level[1]};
  endfunction

  function automatic acc_t rs_sum_rows(input rs_rows_t rows);
    rs_pair_t pair;
    pair = rs_reduce_rows(rows);
    return acc_add(pair.sum_row, pair.carry_row);
  endfunction

  // The scale is split over two cycles. The first keeps the upper halves of
  // sum and carry and the carry out of the lower halves, the second adds.
  typedef struct packed {
    logic [RS_SCALE_W-1:0] sum_row;
    logic [RS_SCALE_W-1:0] carry_row;
    logic                  low_carry;
  } rs_scale_part_t;

  function automatic rs_scale_part_t rs_scale_part(input logic [RS_MU_W-1:0] mu);
    rs_rows_t       rows;
    rs_pair_t       pair;
    acc_t           low_sum_row;
    acc_t           low_carry_row;
    rs_scale_part_t part;
    rows = '0;
    for (int term = 0; term < RS_SCALE_TERMS; term++) begin
      rows[term] = ACC_W'(mu) << RS_SCALE_BITS[term];
    end
    pair           = rs_reduce_rows(rows);
    low_sum_row    = ACC_W'(pair.sum_row[RS_SCALE_SHIFT-1:0]);
    low_carry_row  = ACC_W'(pair.carry_row[RS_SCALE_SHIFT-1:0]);
    part.sum_row   = pair.sum_row[RS_SCALE_SHIFT+:RS_SCALE_W];
    part.carry_row = pair.carry_row[RS_SCALE_SHIFT+:RS_SCALE_W];
    part.low_carry = 1'(acc_add(low_sum_row, low_carry_row) >> RS_SCALE_SHIFT);
    return part;
  endfunction

  // An extra bit 0, set in the sum, turns the low carry into a carry in
  function automatic logic [RS_SCALE_W-1:0] rs_scale_add(input rs_scale_part_t part);
    acc_t sum_row;
    acc_t carry_row;
    sum_row   = ACC_W'({part.sum_row, 1'b1});
    carry_row = ACC_W'({part.carry_row, part.low_carry});
    return RS_SCALE_W'(acc_add(sum_row, carry_row) >> 1);
  endfunction

  function automatic logic [RS_SCALE_W-1:0] rs_scale(input logic [RS_MU_W-1:0] mu);
    return rs_scale_add(rs_scale_part(mu));
  endfunction

endpackage
