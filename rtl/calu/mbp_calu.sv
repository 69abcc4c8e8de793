// ============================================================================
// mbp_calu.sv  Eight-lane ALU datapath with short multipliers
// ============================================================================

module mbp_calu
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
#(
    parameter int unsigned LANES = ALU_LANES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,

    // Lane feed from the load path
    input logic                                      lane_valid_i,
    input vstep_t                                    lane_step_i,
    input step_codes_t                               lane_codes_i,
    input logic        [    LANES-1:0]               lane_mask_i,
    input logic        [    LANES-1:0][SAMPLE_W-1:0] lane_a_i,
    input logic        [SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b_i,

    // Element results and dump results toward the S port
    output vstore_t store_o,

    // Saturation flags, sticky until cleared
    input  logic [ALU_ACCS-1:0] acc_ovf_clear_i,
    output logic [ALU_ACCS-1:0] acc_ovf_o
);

  localparam int unsigned HALF = SUBBLOCKS;
  localparam int unsigned PRE_W = IQ_W + 2;
  localparam int unsigned ENTRY_W = $clog2(DUMP_ENTRIES);

  typedef logic signed [IQ_W-1:0] part_t;
  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [ALU_ACC_W-1:0] acc_t;
  typedef logic signed [DUMP_W-1:0] wide_t;

  localparam int unsigned SPLIT_W = DUMP_W / 2;
  localparam int unsigned UPPER_W = DUMP_W - SPLIT_W;
  localparam int unsigned LOW_W = PRE_W - 1;
  localparam int unsigned HIGH_W = ALU_ACC_W - LOW_W;
  localparam logic [HIGH_W-1:0] HIGH_MAX = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam logic [HIGH_W-1:0] HIGH_MIN = {1'b1, {(HIGH_W - 1) {1'b0}}};

  typedef struct packed {
    logic ovf;
    acc_t value;
  } acc_update_t;

  // ==========================================================================
  // Arithmetic helpers
  // ==========================================================================
  function automatic part_t neg_sat(input part_t value);
    return (value == part_t'(-32768)) ? part_t'(32767) : -value;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic part_t re_of(input logic [SAMPLE_W-1:0] sample);
    return part_t'(sample[SAMPLE_W-1:IQ_W]);
  endfunction

  function automatic part_t im_of(input logic [SAMPLE_W-1:0] sample);
    return part_t'(sample[IQ_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic part_t sat_part(input pre_t value);
    if (value > pre_t'(32767)) return part_t'(32767);
    if (value < pre_t'(-32768)) return part_t'(-32768);
    return value[IQ_W-1:0];
  endfunction

  // Four-lane sum. Two carry-save rows feed a carry-select add, because its
  // halves still fit the cycle when synthesis builds them as ripple chains.
  function automatic wide_t lane_sum(input acc_t a, input acc_t b, input acc_t c, input acc_t d);
    wide_t               sum0;
    wide_t               carry0;
    wide_t               sum1;
    wide_t               carry1;
    logic  [  SPLIT_W:0] low;
    logic  [UPPER_W-1:0] upper;
    logic  [UPPER_W-1:0] upper_carried;
    sum0 = wide_t'(a) ^ wide_t'(b) ^ wide_t'(c);
    carry0 = ((wide_t'(a) & wide_t'(b)) | (wide_t'(a) & wide_t'(c)) |
              (wide_t'(b) & wide_t'(c))) << 1;
    sum1 = sum0 ^ carry0 ^ wide_t'(d);
    carry1 = ((sum0 & carry0) | (sum0 & wide_t'(d)) | (carry0 & wide_t'(d))) << 1;
    low = {1'b0, sum1[SPLIT_W-1:0]} + {1'b0, carry1[SPLIT_W-1:0]};
    upper = sum1[DUMP_W-1:SPLIT_W] + carry1[DUMP_W-1:SPLIT_W];
    upper_carried = sum1[DUMP_W-1:SPLIT_W] + carry1[DUMP_W-1:SPLIT_W] + UPPER_W'(1);
    return {low[SPLIT_W] ? upper_carried : upper, low[SPLIT_W-1:0]};
  endfunction

  // Saturating accumulate. The term moves the upper bits by one at most, and
  // they are taken from the old value, one up or one down. An overflow then
  // follows from those bits and the low carry, ahead of the full sum.
  function automatic acc_update_t accumulate(input acc_t base, input pre_t term);
    logic        [   LOW_W:0] low;
    logic        [HIGH_W-1:0] high;
    logic                     carry;
    logic                     negative;
    acc_update_t              result;
    low          = {1'b0, base[LOW_W-1:0]} + {1'b0, term[LOW_W-1:0]};
    high         = base[ALU_ACC_W-1:LOW_W];
    carry        = low[LOW_W];
    negative     = term[PRE_W-1];
    result.ovf   = 1'b0;
    result.value = {high, low[LOW_W-1:0]};
    if (carry && !negative) begin
      result.value[ALU_ACC_W-1:LOW_W] = high + HIGH_W'(1);
      if (high == HIGH_MAX) begin
        result.ovf   = 1'b1;
        result.value = {1'b0, {(ALU_ACC_W - 1) {1'b1}}};
      end
    end else if (!carry && negative) begin
      result.value[ALU_ACC_W-1:LOW_W] = high - HIGH_W'(1);
      if (high == HIGH_MIN) begin
        result.ovf   = 1'b1;
        result.value = {1'b1, {(ALU_ACC_W - 1) {1'b0}}};
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Stage 1 rotations, sums and compares
  // ==========================================================================
  logic   s1_valid_q;
  logic   s1_corr_q;
  vstep_t s1_step_q;
  code_t  s1_codes_q [LANES] [ALU_ACCS];
  pre_t   s1_re_q    [LANES];
  pre_t   s1_im_q    [LANES];
  part_t  s1_neg_re_q[LANES];
  part_t  s1_neg_im_q[LANES];
  pre_t   pre_re     [LANES];
  pre_t   pre_im     [LANES];

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      part_t a_re;
      part_t a_im;
      part_t b_re;
      part_t b_im;
      pre_t  rot_re;
      pre_t  rot_im;
      pre_t  magnitude;
      code_t code0;

      a_re = re_of(lane_a_i[l]);
      a_im = im_of(lane_a_i[l]);
      b_re = re_of(lane_b_i[l%HALF]);
      b_im = im_of(lane_b_i[l%HALF]);
      pre_re[l] = pre_t'(a_re);
      pre_im[l] = pre_t'(a_im);

      // i^r x B, exact
      case (lane_step_i.operand[1:0])
        2'd0: begin
          rot_re = pre_t'(b_re);
          rot_im = pre_t'(b_im);
        end
        2'd1: begin
          rot_re = -pre_t'(b_im);
          rot_im = pre_t'(b_re);
        end
        2'd2: begin
          rot_re = -pre_t'(b_re);
          rot_im = -pre_t'(b_im);
        end
        default: begin
          rot_re = pre_t'(b_im);
          rot_im = -pre_t'(b_re);
        end
      endcase

      magnitude = (a_re[IQ_W-1] ? -pre_t'(a_re) : pre_t'(a_re)) +
                  (a_im[IQ_W-1] ? -pre_t'(a_im) : pre_t'(a_im));
      code0 = lane_codes_i[l%HALF][0];

      // Element operations use lanes 0 to 3 only
      if (l < HALF) begin
        case (alu_op_e'(lane_step_i.op))
          ALU_ADD: begin
            pre_re[l] = pre_t'(a_re) + rot_re;
            pre_im[l] = pre_t'(a_im) + rot_im;
          end
          ALU_SUB: begin
            pre_re[l] = pre_t'(a_re) - rot_re;
            pre_im[l] = pre_t'(a_im) - rot_im;
          end
          ALU_MAX: begin
            pre_re[l] = (a_re > b_re) ? pre_t'(a_re) : pre_t'(b_re);
            pre_im[l] = (a_im > b_im) ? pre_t'(a_im) : pre_t'(b_im);
          end
          ALU_MIN: begin
            pre_re[l] = (a_re < b_re) ? pre_t'(a_re) : pre_t'(b_re);
            pre_im[l] = (a_im < b_im) ? pre_t'(a_im) : pre_t'(b_im);
          end
          ALU_THR: begin
            if ({1'b0, magnitude} < {2'b00, lane_step_i.operand}) begin
              pre_re[l] = '0;
              pre_im[l] = '0;
            end
          end
          ALU_DESCR: begin
            if (code0.zero) begin
              pre_re[l] = '0;
              pre_im[l] = '0;
            end else begin
              case (code0.rot)
                2'd1: begin
                  pre_re[l] = pre_t'(neg_sat(a_im));
                  pre_im[l] = pre_t'(a_re);
                end
                2'd2: begin
                  pre_re[l] = pre_t'(neg_sat(a_re));
                  pre_im[l] = pre_t'(neg_sat(a_im));
                end
                2'd3: begin
                  pre_re[l] = pre_t'(a_im);
                  pre_im[l] = pre_t'(neg_sat(a_re));
                end
                default: ;
              endcase
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_corr_q  <= 1'b0;
    end else begin
      s1_valid_q <= lane_valid_i;
      s1_corr_q  <= lane_valid_i && (lane_step_i.op == 7'(ALU_CORR));
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid_i) begin
      s1_step_q <= lane_step_i;
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned j = 0; j < ALU_ACCS; j++) begin
          s1_codes_q[l][j] <= lane_codes_i[(lane_step_i.mode==LOAD_BCAST)?0 : l%HALF][j];
        end
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        if (lane_mask_i[l]) begin
          s1_re_q[l]     <= pre_re[l];
          s1_im_q[l]     <= pre_im[l];
          s1_neg_re_q[l] <= neg_sat(re_of(lane_a_i[l]));
          s1_neg_im_q[l] <= neg_sat(im_of(lane_a_i[l]));
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2 element results
  // ==========================================================================
  vstore_t element_store;

  always_comb begin
    element_store       = '0;
    element_store.valid = s1_valid_q && s1_step_q.store;
    element_store.open  = s1_step_q.first;
    element_store.count = s1_step_q.count;
    element_store.pc    = s1_step_q.pc;
    element_store.bank  = s1_step_q.bank_s;
    element_store.desc  = s1_step_q.desc_s;
    for (int unsigned i = 0; i < HALF; i++) begin
      element_store.data[i] = {sat_part(s1_re_q[i]), sat_part(s1_im_q[i])};
    end
  end

  // ==========================================================================
  // Stage 2 accumulators
  // ==========================================================================
  acc_t                              acc_re_q     [LANES][ALU_ACCS];
  acc_t                              acc_im_q     [LANES][ALU_ACCS];
  acc_t                              acc_re_next  [LANES][ALU_ACCS];
  acc_t                              acc_im_next  [LANES][ALU_ACCS];
  logic [   LANES-1:0][ALU_ACCS-1:0] acc_write;
  logic [   LANES-1:0][ALU_ACCS-1:0] dump_clear;
  logic [   LANES-1:0][ALU_ACCS-1:0] acc_enable_q;
  logic [   LANES-1:0][ALU_ACCS-1:0] acc_clear_q;
  logic [ALU_ACCS-1:0]               ovf_set;
  logic                              corr_dump;

  assign corr_dump = s1_corr_q && s1_step_q.dump;

  // Dumped accumulators, decoded with the step that ends the period
  always_comb begin
    dump_clear = '0;
    if (corr_dump) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned j = 0; j < ALU_ACCS; j++) begin
          if (s1_step_q.mode == LOAD_BCAST) begin
            dump_clear[l][j] = (s1_step_q.dump_acc == CTX_W'(j));
          end else begin
            dump_clear[l][j] = (l < HALF) || (s1_step_q.mode == LOAD_TWO);
          end
        end
      end
    end
  end

  // Enables and clears are registered per accumulator one cycle ahead,
  // because a single flag would fan out to every accumulator bit. The dump
  // reads the accumulators one cycle after their last update and clears them
  // in the same cycle, merged with any update of the next step. A reset holds
  // every clear, so the accumulators are zero by the first cycle after it
  // without a reset on each accumulator bit.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_enable_q <= '0;
      acc_clear_q  <= '1;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned j = 0; j < ALU_ACCS; j++) begin
          acc_enable_q[l][j] <= lane_valid_i && (lane_step_i.op == 7'(ALU_CORR)) &&
                                lane_mask_i[l] && lane_step_i.acc_en[j];
          acc_clear_q[l][j] <= (lane_valid_i && (lane_step_i.op == 7'(ALU_CORR)) &&
                                lane_step_i.clear) || dump_clear[l][j];
        end
      end
    end
  end

  always_comb begin
    ovf_set = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned j = 0; j < ALU_ACCS; j++) begin
        code_t       code_lj;
        pre_t        term_re;
        pre_t        term_im;
        logic        enable;
        logic        clear;
        acc_t        base_re;
        acc_t        base_im;
        acc_update_t update_re;
        acc_update_t update_im;

        code_lj = s1_codes_q[l][j];
        case (code_lj.rot)
          2'd0: begin
            term_re = s1_re_q[l];
            term_im = s1_im_q[l];
          end
          2'd1: begin
            term_re = pre_t'(s1_neg_im_q[l]);
            term_im = s1_re_q[l];
          end
          2'd2: begin
            term_re = pre_t'(s1_neg_re_q[l]);
            term_im = pre_t'(s1_neg_im_q[l]);
          end
          default: begin
            term_re = s1_im_q[l];
            term_im = pre_t'(s1_neg_re_q[l]);
          end
        endcase
        if (code_lj.zero) begin
          term_re = '0;
          term_im = '0;
        end

        enable            = acc_enable_q[l][j];
        clear             = acc_clear_q[l][j];
        base_re           = clear ? '0 : acc_re_q[l][j];
        base_im           = clear ? '0 : acc_im_q[l][j];
        update_re         = accumulate(base_re, term_re);
        update_im         = accumulate(base_im, term_im);

        acc_write[l][j]   = enable || clear;
        acc_re_next[l][j] = enable ? update_re.value : '0;
        acc_im_next[l][j] = enable ? update_im.value : '0;
        if (enable && (update_re.ovf || update_im.ovf)) ovf_set[j] = 1'b1;
      end
    end
  end

  // Accumulators are cleared by reset through the clears, by CLR and by dumps
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned j = 0; j < ALU_ACCS; j++) begin
        if (acc_write[l][j]) begin
          acc_re_q[l][j] <= acc_re_next[l][j];
          acc_im_q[l][j] <= acc_im_next[l][j];
        end
      end
    end
  end

  // Set wins over a clear in the same cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_ovf_o <= '0;
    end else begin
      acc_ovf_o <= (acc_ovf_o & ~acc_ovf_clear_i) | ovf_set;
    end
  end

  // ==========================================================================
  // Dump read and lane reduction
  // ==========================================================================
  logic                  dump_q;
  vstep_t                dump_step_q;
  logic                  dump_bcast_q;
  logic   [ALU_ACCS-1:0] dump_pick_q;
  wide_t                 buffer_re_q  [DUMP_ENTRIES];
  wide_t                 buffer_im_q  [DUMP_ENTRIES];
  wide_t                 reduce_re    [DUMP_ENTRIES];
  wide_t                 reduce_im    [DUMP_ENTRIES];
  logic   [ COUNT_W-1:0] dump_groups;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dump_q <= 1'b0;
    end else begin
      dump_q <= corr_dump;
    end
  end

  always_ff @(posedge clk_i) begin
    if (corr_dump) begin
      dump_step_q  <= s1_step_q;
      dump_bcast_q <= (s1_step_q.mode == LOAD_BCAST);
      dump_pick_q  <= ALU_ACCS'(1) << s1_step_q.dump_acc;
    end
  end

  // Lane sums per stream, or one accumulator of every lane in BCAST
  always_comb begin
    for (int unsigned j = 0; j < ALU_ACCS; j++) begin
      reduce_re[j] = lane_sum(acc_re_q[0][j], acc_re_q[1][j], acc_re_q[2][j], acc_re_q[3][j]);
      reduce_im[j] = lane_sum(acc_im_q[0][j], acc_im_q[1][j], acc_im_q[2][j], acc_im_q[3][j]);
      reduce_re[ALU_ACCS+j] =
          lane_sum(acc_re_q[4][j], acc_re_q[5][j], acc_re_q[6][j], acc_re_q[7][j]);
      reduce_im[ALU_ACCS+j] =
          lane_sum(acc_im_q[4][j], acc_im_q[5][j], acc_im_q[6][j], acc_im_q[7][j]);
    end
    if (dump_bcast_q) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        reduce_re[k] = '0;
        reduce_im[k] = '0;
        for (int unsigned j = 0; j < ALU_ACCS; j++) begin
          if (dump_pick_q[j]) begin
            reduce_re[k] = reduce_re[k] | wide_t'(acc_re_q[k][j]);
            reduce_im[k] = reduce_im[k] | wide_t'(acc_im_q[k][j]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_q) begin
      for (int unsigned e = 0; e < DUMP_ENTRIES; e++) begin
        buffer_re_q[e] <= reduce_re[e];
        buffer_im_q[e] <= reduce_im[e];
      end
    end
  end

  // Results per dump over results per cycle
  assign dump_groups = (dump_step_q.mode == LOAD_TWO) ?
                       COUNT_W'(16) >> dump_step_q.log_c : COUNT_W'(8) >> dump_step_q.log_c;

  // ==========================================================================
  // Dump drain at c results per cycle
  // ==========================================================================
  logic                 drain_q;
  logic   [COUNT_W-1:0] drain_left_q;
  logic   [ENTRY_W-1:0] drain_entry_q;
  logic                 drain_open_q;
  vstep_t               drain_step_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q       <= 1'b0;
      drain_left_q  <= '0;
      drain_entry_q <= '0;
      drain_open_q  <= 1'b0;
    end else if (halt_i) begin
      drain_q <= 1'b0;
    end else if (dump_q) begin
      drain_q       <= 1'b1;
      drain_left_q  <= dump_groups;
      drain_entry_q <= '0;
      drain_open_q  <= dump_step_q.dump_open;
    end else if (drain_q) begin
      drain_q       <= (drain_left_q != COUNT_W'(1));
      drain_left_q  <= drain_left_q - COUNT_W'(1);
      drain_entry_q <= drain_entry_q + (ENTRY_W'(1) << drain_step_q.log_c);
      drain_open_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_q) drain_step_q <= dump_step_q;
  end

  // ==========================================================================
  // Dump shift and convergent rounding
  // ==========================================================================
  logic              round_valid_q;
  logic              round_open_q;
  logic   [     2:0] round_count_q;
  // Only the PC, bank and S descriptor of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  vstep_t            round_step_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wide_t             round_re_q    [HALF];
  wide_t             round_im_q    [HALF];
  logic   [HALF-1:0] round_up_re_q;
  logic   [HALF-1:0] round_up_im_q;

  function automatic logic [DUMP_W:0] shift_round(input wide_t value,
                                                  input logic [POST_SHIFT_W-1:0] shift);
    wide_t              quotient;
    logic  [  DUMP_W:0] guard_bits;
    logic               guard;
    logic               sticky;
    logic  [DUMP_W-1:0] below;
    quotient = value >>> shift;
    guard_bits = ({value, 1'b0} >> shift) & (DUMP_W + 1)'(1);
    guard = (guard_bits != '0);
    below    = (shift > POST_SHIFT_W'(1)) ? ((DUMP_W'(1) << (shift - POST_SHIFT_W'(1))) - DUMP_W'(1)) : '0;
    sticky = |(value & below);
    return {quotient, guard && (sticky || quotient[0])};
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      round_valid_q <= 1'b0;
    end else begin
      round_valid_q <= drain_q && !halt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_q) begin
      round_open_q  <= drain_open_q;
      round_count_q <= 3'd1 << drain_step_q.log_c;
      round_step_q  <= drain_step_q;
      for (int unsigned i = 0; i < HALF; i++) begin
        logic [ENTRY_W-1:0] entry;
        entry = drain_entry_q + ENTRY_W'(i);
        if (i < (32'd1 << drain_step_q.log_c)) begin
          {round_re_q[i], round_up_re_q[i]} <= shift_round(buffer_re_q[entry], drain_step_q.shift);
          {round_im_q[i], round_up_im_q[i]} <= shift_round(buffer_im_q[entry], drain_step_q.shift);
        end
      end
    end
  end

  // ==========================================================================
  // Result select
  // ==========================================================================
  vstore_t dump_store;

  always_comb begin
    dump_store       = '0;
    dump_store.valid = round_valid_q;
    dump_store.open  = round_open_q;
    dump_store.count = round_count_q;
    dump_store.pc    = round_step_q.pc;
    dump_store.bank  = round_step_q.bank_s;
    dump_store.desc  = round_step_q.desc_s;
    for (int unsigned i = 0; i < HALF; i++) begin
      dump_store.data[i] = sat_pack(round_re_q[i] + wide_t'(round_up_re_q[i]),
                                    round_im_q[i] + wide_t'(round_up_im_q[i]));
    end
  end

  // Element results and dumps never meet, because the start rule keeps
  // stores of successive operations apart on the S port
  assign store_o = dump_store.valid ? dump_store : element_store;

endmodule
