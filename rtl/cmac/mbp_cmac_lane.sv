// ============================================================================
// mbp_cmac_lane.sv  One MAC lane with complex multiplier and accumulator
// ============================================================================

module mbp_cmac_lane
  import mbp_pkg::*;
  import mbp_cmac_pkg::*;
#(
    parameter bit          HAS_BUTTERFLY = 1'b1,
    parameter int unsigned LANE          = 0
) (
    input logic clk_i,

    // Stage 1 operands, x times y, with x.I of the cross product x.I y.Q
    // in its own register
    input logic                load_1_i,
    input logic [SAMPLE_W-1:0] x_i,
    input logic [SAMPLE_W-1:0] y_i,
    input logic [    IQ_W-1:0] cross_i,
    input logic [SAMPLE_W-1:0] a_i,

    // Stage 2 and 3 controls
    input logic     load_2_i,
    input mac_ctl_t ctl_2_i,
    input logic     load_3_i,
    input wide_t    peer_re_i,
    input wide_t    peer_im_i,
    input logic     acc_enable_i,
    input logic     acc_clear_i,

    // Stage 2 term toward the other lanes and the demapper, stage 3 sum
    // toward the 4-point DFT
    output wide_t term_re_o,
    output wide_t term_im_o,
    output prod_t scale_o,
    output wide_t sum_re_o,
    output wide_t sum_im_o,

    output acc_t                acc_re_o,
    output acc_t                acc_im_o,
    output logic                acc_ovf_o,
    output logic [   MAG_W-1:0] magnitude_o,
    output logic [SAMPLE_W-1:0] result_o
);

  localparam int unsigned SPLIT_W = TERM_W / 2;
  localparam int unsigned UPPER_W = TERM_W - SPLIT_W;
  localparam int unsigned HIGH_W = MAC_ACC_W - TERM_W;
  localparam logic [HIGH_W-1:0] HIGH_MAX = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam logic [HIGH_W-1:0] HIGH_MIN = {1'b1, {(HIGH_W - 1) {1'b0}}};

  // ==========================================================================
  // Helpers
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic part_t re_of(input logic [SAMPLE_W-1:0] sample);
    return part_t'(sample[SAMPLE_W-1:IQ_W]);
  endfunction

  function automatic part_t im_of(input logic [SAMPLE_W-1:0] sample);
    return part_t'(sample[IQ_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturating 40-bit update. The low part is a carry-select add of the
  // term's width. The term moves the upper accumulator bits by one at most,
  // so they are taken from the old value, one up or one down, and an overflow
  // follows from those bits and the low carry.
  function automatic acc_update_t accumulate(input acc_t base, input term_t term);
    logic        [ SPLIT_W:0] low;
    logic        [ UPPER_W:0] middle;
    logic        [ UPPER_W:0] middle_carried;
    logic        [HIGH_W-1:0] high;
    logic                     carry;
    logic                     negative;
    acc_update_t              update;
    low = {1'b0, base[SPLIT_W-1:0]} + {1'b0, term[SPLIT_W-1:0]};
    middle = {1'b0, base[TERM_W-1:SPLIT_W]} + {1'b0, term[TERM_W-1:SPLIT_W]};
    middle_carried = {1'b0, base[TERM_W-1:SPLIT_W]} + {1'b0, term[TERM_W-1:SPLIT_W]} +
                     (UPPER_W + 1)'(1);
    if (low[SPLIT_W]) middle = middle_carried;
    carry        = middle[UPPER_W];
    high         = base[MAC_ACC_W-1:TERM_W];
    negative     = term[TERM_W-1];
    update.ovf   = 1'b0;
    update.value = {high, middle[UPPER_W-1:0], low[SPLIT_W-1:0]};
    if (carry && !negative) begin
      update.value[MAC_ACC_W-1:TERM_W] = high + HIGH_W'(1);
      if (high == HIGH_MAX) begin
        update.ovf   = 1'b1;
        update.value = ACC_MAX;
      end
    end else if (!carry && negative) begin
      update.value[MAC_ACC_W-1:TERM_W] = high - HIGH_W'(1);
      if (high == HIGH_MIN) begin
        update.ovf   = 1'b1;
        update.value = ACC_MIN;
      end
    end
    return update;
  endfunction

  // x times y as x times the high half of y and x times the low half
  function automatic split_prod_t product(input part_t x, input part_t y);
    split_prod_t result;
    result.low  = x * $signed({1'b0, y[HALF_W-1:0]});
    result.high = x * $signed(y[IQ_W-1:HALF_W]);
    return result;
  endfunction

  // p + q or p - q from their partial products: three carry-save rows, the
  // last one holding the carries of the negation, and a carry-select add
  localparam int unsigned SUM_SPLIT_W = WIDE_W / 2;
  localparam int unsigned SUM_UPPER_W = WIDE_W - SUM_SPLIT_W;

  function automatic term_t add_products(input split_prod_t p, input split_prod_t q,
                                         input logic subtract);
    logic [     WIDE_W-1:0] row           [5];
    logic [     WIDE_W-1:0] sum;
    logic [     WIDE_W-1:0] carry;
    logic [  SUM_SPLIT_W:0] low;
    logic [SUM_UPPER_W-1:0] upper;
    logic [SUM_UPPER_W-1:0] upper_carried;
    row[0] = wide_t'(p.high) <<< HALF_W;
    row[1] = wide_t'(p.low);
    row[2] = wide_t'(q.high) <<< HALF_W;
    row[3] = wide_t'(q.low);
    row[4] = '0;
    if (subtract) begin
      row[2] = ~row[2];
      row[3] = ~row[3];
      row[4] = WIDE_W'(2);
    end
    sum   = row[0];
    carry = row[1];
    for (int unsigned i = 2; i < 5; i++) begin
      logic [WIDE_W-1:0] next_sum;
      next_sum = sum ^ carry ^ row[i];
      carry    = ((sum & carry) | (sum & row[i]) | (carry & row[i])) << 1;
      sum      = next_sum;
    end
    low = {1'b0, sum[SUM_SPLIT_W-1:0]} + {1'b0, carry[SUM_SPLIT_W-1:0]};
    upper = sum[WIDE_W-1:SUM_SPLIT_W] + carry[WIDE_W-1:SUM_SPLIT_W];
    upper_carried = sum[WIDE_W-1:SUM_SPLIT_W] + carry[WIDE_W-1:SUM_SPLIT_W] + SUM_UPPER_W'(1);
    return term_t'({low[SUM_SPLIT_W] ? upper_carried : upper, low[SUM_SPLIT_W-1:0]});
  endfunction

  // One product on its own, whose low half needs no add
  function automatic term_t whole(input split_prod_t p);
    return term_t'((wide_t'(p.high) <<< HALF_W) + wide_t'(p.low));
  endfunction

  // sat16(rnd(value / 2^16)), round half to even
  function automatic part_t round_sat(input wide_t value);
    round_t rounded;
    logic   up;
    up = value[RESULT_SHIFT-1] && ((value[RESULT_SHIFT-2:0] != '0) || value[RESULT_SHIFT]);
    rounded = round_t'(value >>> RESULT_SHIFT) + round_t'(up);
    if (rounded > round_t'(32767)) return part_t'(32767);
    if (rounded < round_t'(-32768)) return part_t'(-32768);
    return rounded[IQ_W-1:0];
  endfunction

  // ==========================================================================
  // Stage 1 real products
  // ==========================================================================
  split_prod_t                prod_rr_q;
  split_prod_t                prod_qq_q;
  split_prod_t                prod_rq_q;
  split_prod_t                prod_qr_q;
  logic        [SAMPLE_W-1:0] a_1_q;

  always_ff @(posedge clk_i) begin
    if (load_1_i) begin
      prod_rr_q <= product(re_of(x_i), re_of(y_i));
      prod_qq_q <= product(im_of(x_i), im_of(y_i));
      prod_rq_q <= product(part_t'(cross_i), im_of(y_i));
      prod_qr_q <= product(im_of(x_i), re_of(y_i));
      a_1_q     <= a_i;
    end
  end

  // ==========================================================================
  // Stage 2 sums and product shift
  // ==========================================================================

  // DEMAP takes the products one by one: w' I, w' Q and w' a from the
  // weight in both parts of y and the amplitude in the cross operand
  logic                 demap;
  term_t                sum_re;
  term_t                sum_im;
  wide_t                value_re;
  wide_t                value_im;
  wide_t                value_re_q;
  wide_t                value_im_q;
  prod_t                scale_q;
  logic  [SAMPLE_W-1:0] a_2_q;

  assign demap = (ctl_2_i.kind == MAC_KIND_DEMAP);

  always_comb begin
    if (demap) begin
      sum_re = whole(prod_rr_q);
      sum_im = whole(prod_qr_q);
    end else if (ctl_2_i.conj || ctl_2_i.square) begin
      sum_re = add_products(prod_rr_q, prod_qq_q, 1'b0);
      sum_im = add_products(prod_qr_q, prod_rq_q, 1'b1);
    end else begin
      sum_re = add_products(prod_rr_q, prod_qq_q, 1'b1);
      sum_im = add_products(prod_rq_q, prod_qr_q, 1'b0);
    end

    value_re = wide_t'(sum_re);
    value_im = wide_t'(sum_im);
    if (ctl_2_i.accumulate) begin
      value_re = wide_t'(sum_re) >>> ctl_2_i.shift;
      value_im = wide_t'(sum_im) >>> ctl_2_i.shift;
      if (ctl_2_i.square) value_im = '0;
    end else if (ctl_2_i.kind == MAC_KIND_CMUL) begin
      value_re = wide_t'(sum_re) <<< 1;
      value_im = wide_t'(sum_im) <<< 1;
    end else if (ctl_2_i.kind == MAC_KIND_COPY) begin
      value_re = wide_t'(re_of(a_1_q)) <<< RESULT_SHIFT;
      value_im = wide_t'(im_of(a_1_q)) <<< RESULT_SHIFT;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_2_i) begin
      value_re_q <= value_re;
      value_im_q <= value_im;
      a_2_q      <= a_1_q;
    end
    if (load_2_i && demap) scale_q <= prod_t'(whole(prod_rq_q));
  end

  assign magnitude_o = value_re_q[MAG_W-1:0];
  assign term_re_o   = value_re_q;
  assign term_im_o   = value_im_q;
  assign scale_o     = scale_q;

  // ==========================================================================
  // Stage 3 accumulator
  // ==========================================================================
  acc_t        acc_re_q;
  acc_t        acc_im_q;
  acc_t        next_re;
  acc_t        next_im;
  acc_update_t update_re;
  acc_update_t update_im;

  // A clear picks the bare term after the add instead of zeroing its input,
  // so that the clear's fan-out to every accumulator bit runs beside the add
  assign update_re = accumulate(acc_re_q, term_t'(value_re_q));
  assign update_im = accumulate(acc_im_q, term_t'(value_im_q));
  assign next_re   = acc_clear_i ? acc_t'(term_t'(value_re_q)) : update_re.value;
  assign next_im   = acc_clear_i ? acc_t'(term_t'(value_im_q)) : update_im.value;
  assign acc_ovf_o = acc_enable_i && !acc_clear_i && (update_re.ovf || update_im.ovf);

  // Accumulators are datapath state, cleared by CLR and dumps only
  always_ff @(posedge clk_i) begin
    if (acc_enable_i) begin
      acc_re_q <= next_re;
      acc_im_q <= next_im;
    end else if (acc_clear_i) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end
  end

  assign acc_re_o = acc_re_q;
  assign acc_im_o = acc_im_q;

  // ==========================================================================
  // Stage 3 butterfly add
  // ==========================================================================
  wide_t out_re;
  wide_t out_im;
  wide_t out_re_q;
  wide_t out_im_q;

  if (HAS_BUTTERFLY) begin : g_butterfly
    localparam bit ODD_LANE = (LANE % 2 == 1);

    logic  bfly;
    logic  quad;
    logic  first_half_q;
    logic  first_value_q;
    logic  first_peer_q;
    logic  second_peer_q;
    logic  subtract_q;
    wide_t half_re;
    wide_t half_im;
    wide_t first_re;
    wide_t first_im;
    wide_t second_re;
    wide_t second_im;

    // One adder serves every operation. Radix-2 lanes give S[2n] = A + t in
    // even lanes and S[2n+1] = A - t in odd lanes. The radix-4 first
    // additions are u0 = a + t2 in lane 0 and u1 = a - t2 in lane 2, both
    // from x0, and v0 = t1 + t3 in lane 1 and v1 = t1 - t3 in lane 3. The
    // operand selects are decoded a stage early to keep them off the adder.
    assign bfly = (ctl_2_i.kind == MAC_KIND_BFLY);
    assign quad = (ctl_2_i.kind == MAC_KIND_BFLY4);

    always_ff @(posedge clk_i) begin
      if (load_2_i) begin
        first_half_q  <= bfly || (quad && !ODD_LANE);
        first_value_q <= quad && (LANE == 1);
        first_peer_q  <= quad && (LANE == 3);
        second_peer_q <= quad && (LANE < 2);
        subtract_q    <= quad ? (LANE >= 2) : bfly && ODD_LANE;
      end
    end

    assign half_re = wide_t'(re_of(a_2_q)) <<< (RESULT_SHIFT - 1);
    assign half_im = wide_t'(im_of(a_2_q)) <<< (RESULT_SHIFT - 1);
    assign first_re  = (half_re & {WIDE_W{first_half_q}}) | (value_re_q & {WIDE_W{first_value_q}}) |
                       (peer_re_i & {WIDE_W{first_peer_q}});
    assign first_im  = (half_im & {WIDE_W{first_half_q}}) | (value_im_q & {WIDE_W{first_value_q}}) |
                       (peer_im_i & {WIDE_W{first_peer_q}});
    assign second_re = second_peer_q ? peer_re_i : value_re_q;
    assign second_im = second_peer_q ? peer_im_i : value_im_q;
    assign out_re = add_select(first_re, second_re, subtract_q);
    assign out_im = add_select(first_im, second_im, subtract_q);
  end else begin : g_no_butterfly
    // The butterfly operand and the peer term are unused without the butterfly
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [SAMPLE_W-1:0] a_unused;
    wide_t                peer_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign a_unused    = a_2_q;
    assign peer_unused = peer_re_i ^ peer_im_i;
    assign out_re      = value_re_q;
    assign out_im      = value_im_q;
  end

  always_ff @(posedge clk_i) begin
    if (load_3_i) begin
      out_re_q <= out_re;
      out_im_q <= out_im;
    end
  end

  // ==========================================================================
  // Stage 4 rounding and saturation
  // ==========================================================================
  assign result_o = {round_sat(out_re_q), round_sat(out_im_q)};
  assign sum_re_o = out_re_q;
  assign sum_im_o = out_im_q;

endmodule
