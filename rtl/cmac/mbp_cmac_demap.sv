// ============================================================================
// mbp_cmac_demap.sv  Soft-bit demapper terms, scaling and byte packing
// ============================================================================

module mbp_cmac_demap
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
  import mbp_cmac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Symbols as the lanes load them, and the step records of the lanes'
    // stages one, two and three cycles later. Only the demapper's fields and
    // the store fields of a step are read.
    input logic                                 lane_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input vstep_t                               lane_step_i,
    input vstep_t                               step_1_i,
    input vstep_t                               step_2_i,
    input vstep_t                               step_3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [MAC_LANES-1:0][SAMPLE_W-1:0] lane_x_i,

    // w' I, w' Q and w' a from the lanes' sum stage, two cycles later
    input wide_t [MAC_LANES-1:0] weighted_re_i,
    input wide_t [MAC_LANES-1:0] weighted_im_i,
    input prod_t [MAC_LANES-1:0] weighted_amp_i,

    // LLR words toward the S port
    output vstore_t store_o
);

  typedef logic [DEMAP_MAG_W-1:0] magnitude_t;

  // Step fields that the last stages read
  typedef struct packed {
    demap_const_e             constellation;
    logic [2:0]               count;
    logic                     first;
    logic                     last;
    logic [DEMAP_SHIFT_W-1:0] shift;
    logic [ITCM_AW-1:0]       pc;
    logic [BANK_W-1:0]        bank;
    stream_desc_t             desc;
  } demap_step_t;

  // A term after the shift: above +126 or below -127, its low byte and the
  // rounding increment
  typedef struct packed {
    logic high;
    logic low;
    llr_t value;
    logic up;
  } scaled_t;

  localparam wide_t HIGH_LIMIT = wide_t'(LLR_MAX) - wide_t'(1);
  localparam wide_t LOW_LIMIT = -wide_t'(LLR_MAX);
  localparam int unsigned HALF_LANES = MAC_LANES / 2;
  localparam int unsigned QAM64_BITS = 6;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic demap_step_t fields_of(input vstep_t step);
    demap_step_t fields;
    fields.constellation = demap_const_e'(step.operand[VOPND_DEMAP_CONST_LSB+:2]);
    fields.count         = step.count;
    fields.first         = step.first;
    fields.last          = step.last;
    fields.shift         = step.demap_shift;
    fields.pc            = step.pc;
    fields.bank          = step.bank_s;
    fields.desc          = step.desc_s;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic demap_region_t region_of(input part_t value, input magnitude_t limit_2,
                                              input magnitude_t limit_4, input magnitude_t limit_6);
    demap_region_t region;
    magnitude_t    magnitude;
    magnitude       = value[IQ_W-1] ? magnitude_t'(-DEMAP_MAG_W'(value)) : magnitude_t'(value);
    region.negative = value[IQ_W-1];
    region.above_2  = magnitude > limit_2;
    region.above_4  = magnitude > limit_4;
    region.above_6  = magnitude > limit_6;
    return region;
  endfunction

  // Row selects of the term of one bit. Units 0 and 2 of a lane take the I
  // part, units 1 and 3 the Q part, and at 64QAM units 0 and 1 of lanes 2
  // and 3 form k of the symbol two lanes down.
  function automatic demap_term_ctl_t term_ctl(input demap_const_e constellation,
                                               input int unsigned lane, input int unsigned unit,
                                               input demap_region_t region);
    demap_term_ctl_t ctl;
    logic            positive;
    positive = !region.negative;
    ctl      = '0;
    case (constellation)
      DEMAP_BPSK: begin
        ctl.part[0]    = 1'b1;
        ctl.part_other = 1'b1;
      end
      DEMAP_QPSK: ctl.part[0] = 1'b1;
      DEMAP_QAM16: begin
        if (unit < 2) begin
          // g(v)
          if (region.above_2) begin
            ctl.part[1]    = 1'b1;
            ctl.amp[0]     = 1'b1;
            ctl.amp_negate = positive;
          end else begin
            ctl.part[0] = 1'b1;
          end
        end else begin
          // 2a - abs(v)
          ctl.part[0]     = 1'b1;
          ctl.part_negate = positive;
          ctl.amp[0]      = 1'b1;
        end
      end
      default: begin
        if (lane >= HALF_LANES) begin
          // k(abs(v))
          ctl.part_lower = 1'b1;
          if (region.above_4) begin
            ctl.part_negate  = positive;
            ctl.amp_lower[1] = 1'b1;
            ctl.extra_lower  = 1'b1;
          end else begin
            ctl.part_negate  = !positive;
            ctl.amp_lower[0] = 1'b1;
            ctl.amp_negate   = 1'b1;
          end
        end else if (unit < 2) begin
          // sgn(v) f(abs(v))
          if (region.above_6) begin
            ctl.part[2]      = 1'b1;
            ctl.amp[2]       = 1'b1;
            ctl.amp_negate   = positive;
            ctl.extra[1]     = 1'b1;
            ctl.extra_negate = positive;
          end else if (region.above_4) begin
            ctl.part[0]      = 1'b1;
            ctl.part_twice   = 1'b1;
            ctl.amp[1]       = 1'b1;
            ctl.amp_negate   = positive;
            ctl.extra[0]     = 1'b1;
            ctl.extra_negate = positive;
          end else if (region.above_2) begin
            ctl.part[1]    = 1'b1;
            ctl.amp[0]     = 1'b1;
            ctl.amp_negate = positive;
          end else begin
            ctl.part[0] = 1'b1;
          end
        end else begin
          // h(abs(v))
          ctl.part_negate = positive;
          if (region.above_6) begin
            ctl.part[1]  = 1'b1;
            ctl.amp[2]   = 1'b1;
            ctl.extra[0] = 1'b1;
          end else if (region.above_2) begin
            ctl.part[0] = 1'b1;
            ctl.amp[1]  = 1'b1;
          end else begin
            ctl.part[1]  = 1'b1;
            ctl.amp[1]   = 1'b1;
            ctl.extra[0] = 1'b1;
          end
        end
      end
    endcase
    return ctl;
  endfunction

  // A term carries a bit of the step
  function automatic logic term_used(input demap_const_e constellation, input logic [2:0] count,
                                     input int unsigned lane, input int unsigned unit);
    case (constellation)
      DEMAP_BPSK:  return (unit == 0) && (lane < 32'(count));
      DEMAP_QPSK:  return (unit < 2) && (lane < 32'(count));
      DEMAP_QAM16: return lane < 32'(count);
      default: begin
        if (lane >= HALF_LANES) return (unit < 2) && (lane - HALF_LANES < 32'(count));
        return lane < 32'(count);
      end
    endcase
  endfunction

  // Carries of a carry-save row, moved up one bit over a new low bit. The
  // carry out of the top bit leaves the width.
  function automatic wide_t majority(input logic [WIDE_W-2:0] a, input logic [WIDE_W-2:0] b,
                                     input logic [WIDE_W-2:0] c, input logic low);
    return {(a & b) | (a & c) | (b & c), low};
  endfunction

  // a + b + carry as a parallel-prefix add. The term stage has the row
  // selects and two carry-save steps ahead of its add, so the carries are
  // formed in six levels instead of rippling through a half of the width.
  // The carry out and the last group propagates are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wide_t add_carry(input wide_t a, input wide_t b, input logic carry);
    logic [WIDE_W-1:0] propagate;
    logic [WIDE_W-1:0] group_generate;
    logic [WIDE_W-1:0] group_propagate;
    propagate         = a ^ b;
    group_generate    = a & b;
    group_generate[0] = group_generate[0] | (propagate[0] & carry);
    group_propagate   = propagate;
    for (int unsigned span = 1; span < WIDE_W; span = span * 2) begin
      logic [WIDE_W-1:0] next_generate;
      logic [WIDE_W-1:0] next_propagate;
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int unsigned i = span; i < WIDE_W; i++) begin
        next_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
        next_propagate[i] = group_propagate[i] & group_propagate[i-span];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
    return propagate ^ {group_generate[WIDE_W-2:0], carry};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // V = c1 w'v + c2 w'a from four rows in two carry-save steps and one add.
  // Row 1 is never negated, so the one of each negated row fits a free low
  // bit: the two carry rows and the carry-in. V fits 34 bits, so the rows
  // wrap there.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wide_t term(input wide_t part, input wide_t other, input wide_t amp,
                                 input wide_t part_lower, input wide_t amp_lower,
                                 input demap_term_ctl_t ctl);
    wide_t row[4];
    wide_t sum;
    wide_t carry;
    wide_t next_sum;
    row[0] = (part & {WIDE_W{ctl.part[0]}}) | ((part <<< 1) & {WIDE_W{ctl.part[1]}}) |
             ((part <<< 2) & {WIDE_W{ctl.part[2]}}) | (part_lower & {WIDE_W{ctl.part_lower}});
    row[1] = ((part <<< 1) & {WIDE_W{ctl.part_twice}}) | (other & {WIDE_W{ctl.part_other}});
    row[2] = ((amp <<< 1) & {WIDE_W{ctl.amp[0]}}) | ((amp <<< 2) & {WIDE_W{ctl.amp[1]}}) |
             ((amp <<< 3) & {WIDE_W{ctl.amp[2]}}) |
             ((amp_lower <<< 1) & {WIDE_W{ctl.amp_lower[0]}}) |
             ((amp_lower <<< 2) & {WIDE_W{ctl.amp_lower[1]}});
    row[3] = ((amp <<< 1) & {WIDE_W{ctl.extra[0]}}) | ((amp <<< 2) & {WIDE_W{ctl.extra[1]}}) |
             ((amp_lower <<< 1) & {WIDE_W{ctl.extra_lower}});
    if (ctl.part_negate) row[0] = ~row[0];
    if (ctl.amp_negate) row[2] = ~row[2];
    if (ctl.extra_negate) row[3] = ~row[3];

    sum = row[0] ^ row[1] ^ row[2];
    carry = majority(row[0][WIDE_W-2:0], row[1][WIDE_W-2:0], row[2][WIDE_W-2:0], ctl.part_negate);
    next_sum = sum ^ carry ^ row[3];
    carry = majority(sum[WIDE_W-2:0], carry[WIDE_W-2:0], row[3][WIDE_W-2:0], ctl.amp_negate);
    return add_carry(next_sum, carry, ctl.extra_negate);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // q = value >>> shift, rounded half to even by bit shift-1 and the bits
  // below it, before saturation
  function automatic scaled_t scale(input wide_t value, input logic [DEMAP_SHIFT_W-1:0] shift,
                                    input wide_t guard_mask, input wide_t below_mask);
    wide_t   shifted;
    scaled_t result;
    shifted      = value >>> shift;
    result.high  = (shifted > HIGH_LIMIT);
    result.low   = (shifted < LOW_LIMIT);
    result.value = llr_t'(shifted[DEMAP_LLR_W-1:0]);
    result.up    = ((value & guard_mask) != '0) && (((value & below_mask) != '0) || shifted[0]);
    return result;
  endfunction

  // sat127 of q plus its rounding increment
  function automatic llr_t saturate(input scaled_t scaled);
    if (scaled.high) return LLR_MAX;
    if (scaled.low) return -LLR_MAX;
    return scaled.value + llr_t'(scaled.up);
  endfunction

  // ==========================================================================
  // Fault window
  // ==========================================================================

  // A fault empties the stages and the packer. Symbols that reached the
  // lanes by the fault cycle arrive for four more cycles and are dropped
  // too, because every word they give would be presented after the fault.
  localparam int unsigned FAULT_AGE = 4;

  logic [FAULT_AGE-1:0] fault_age_q;
  logic                 take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_age_q <= '0;
    end else begin
      fault_age_q <= {fault_age_q[FAULT_AGE-2:0], flush_i};
    end
  end

  assign take = lane_valid_i && !flush_i && (fault_age_q == '0);

  // ==========================================================================
  // Breakpoint regions, t+5
  // ==========================================================================
  magnitude_t                    amp_2;
  magnitude_t                    amp_4;
  magnitude_t                    amp_6;
  demap_region_t [MAC_LANES-1:0] region_re;
  demap_region_t [MAC_LANES-1:0] region_im;
  logic                          valid_region_q;
  demap_region_t [MAC_LANES-1:0] region_re_q;
  demap_region_t [MAC_LANES-1:0] region_im_q;

  always_comb begin
    amp_2 = magnitude_t'(lane_step_i.demap_amp) << 1;
    amp_4 = magnitude_t'(lane_step_i.demap_amp) << 2;
    amp_6 = amp_2 + amp_4;
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      region_re[l] = region_of(part_t'(lane_x_i[l][SAMPLE_W-1:IQ_W]), amp_2, amp_4, amp_6);
      region_im[l] = region_of(part_t'(lane_x_i[l][IQ_W-1:0]), amp_2, amp_4, amp_6);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      if (take && (l < 32'(lane_step_i.count))) begin
        region_re_q[l] <= region_re[l];
        region_im_q[l] <= region_im[l];
      end
    end
  end

  // ==========================================================================
  // Row selects, t+6
  // ==========================================================================
  demap_term_ctl_t [MAC_LANES-1:0][DEMAP_TERMS-1:0] ctl;
  logic                                             valid_ctl_q;
  demap_term_ctl_t [MAC_LANES-1:0][DEMAP_TERMS-1:0] ctl_q;

  always_comb begin
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      for (int unsigned u = 0; u < DEMAP_TERMS; u++) begin
        demap_const_e  constellation;
        demap_region_t region;
        int unsigned   source;
        constellation  = demap_const_e'(step_1_i.operand[VOPND_DEMAP_CONST_LSB+:2]);
        source         = ((constellation == DEMAP_QAM64) && (l >= HALF_LANES)) ? l - HALF_LANES : l;
        region         = (u % 2 == 0) ? region_re_q[source] : region_im_q[source];
        ctl[l][u]      = term_ctl(constellation, l, u, region);
        ctl[l][u].used = term_used(constellation, step_1_i.count, l, u);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_region_q) ctl_q <= ctl;
  end

  // ==========================================================================
  // Terms, t+7
  // ==========================================================================
  logic                                   valid_term_q;
  logic  [MAC_LANES-1:0][DEMAP_TERMS-1:0] used_term_q;
  wide_t [MAC_LANES-1:0][DEMAP_TERMS-1:0] term_q;
  wide_t                                  guard_mask_q;
  wide_t                                  below_mask_q;

  always_ff @(posedge clk_i) begin
    if (valid_ctl_q) begin
      guard_mask_q <= (wide_t'(1) << step_2_i.demap_shift) >> 1;
      below_mask_q <= ((wide_t'(1) << step_2_i.demap_shift) >> 1) - wide_t'(1);
      for (int unsigned l = 0; l < MAC_LANES; l++) begin
        for (int unsigned u = 0; u < DEMAP_TERMS; u++) used_term_q[l][u] <= ctl_q[l][u].used;
      end
    end
  end

  for (genvar l = 0; l < MAC_LANES; l++) begin : g_lane
    for (genvar u = 0; u < DEMAP_TERMS; u++) begin : g_term
      // Units 0 and 1 of lanes 2 and 3 also take the products of the symbol
      // two lanes down, for its bits 4 and 5 at 64QAM
      localparam bit HAS_LOWER = (l >= HALF_LANES) && (u < 2);
      localparam int unsigned LOWER = HAS_LOWER ? l - HALF_LANES : l;

      wide_t part;
      wide_t other;
      wide_t amp;
      wide_t part_lower;
      wide_t amp_lower;

      assign part = (u % 2 == 0) ? weighted_re_i[l] : weighted_im_i[l];
      assign other = weighted_im_i[l];
      assign amp = wide_t'(weighted_amp_i[l]);
      assign part_lower = !HAS_LOWER ? '0 :
                          (u % 2 == 0) ? weighted_re_i[LOWER] : weighted_im_i[LOWER];
      assign amp_lower = HAS_LOWER ? wide_t'(weighted_amp_i[LOWER]) : '0;

      always_ff @(posedge clk_i) begin
        if (valid_ctl_q && ctl_q[l][u].used) begin
          term_q[l][u] <= term(part, other, amp, part_lower, amp_lower, ctl_q[l][u]);
        end
      end
    end
  end

  // ==========================================================================
  // Shift and rounding, t+8
  // ==========================================================================
  logic                                         valid_scale_q;
  demap_step_t                                  step_scale_q;
  scaled_t     [MAC_LANES-1:0][DEMAP_TERMS-1:0] scaled_q;

  always_ff @(posedge clk_i) begin
    if (valid_term_q) step_scale_q <= fields_of(step_3_i);
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      for (int unsigned u = 0; u < DEMAP_TERMS; u++) begin
        if (valid_term_q && used_term_q[l][u]) begin
          scaled_q[l][u] <= scale(term_q[l][u], step_3_i.demap_shift, guard_mask_q, below_mask_q);
        end
      end
    end
  end

  // ==========================================================================
  // Saturation and the step's bytes in stream order, t+9
  // ==========================================================================

  // Byte k of a step is symbol k at BPSK, bit k mod 2 of symbol k/2 at QPSK
  // and bit k mod 4 of symbol k/4 at 16QAM. At 64QAM bits 0 to 3 of symbol
  // k/6 come from its lane and bits 4 and 5 from the lane two up. Bytes
  // past the step's own are zero, which pads the last word.
  llr_t        [    MAC_LANES-1:0][DEMAP_TERMS-1:0] llr;
  llr_t        [  DEMAP_BYTES-1:0]                  bytes;
  logic        [DEMAP_COUNT_W-1:0]                  byte_count;
  logic                                             valid_byte_q;
  // The packer reads only the flags and the store fields of the step
  /* verilator lint_off UNUSEDSIGNAL */
  demap_step_t                                      step_byte_q;
  /* verilator lint_on UNUSEDSIGNAL */
  llr_t        [  DEMAP_BYTES-1:0]                  bytes_q;
  logic        [DEMAP_COUNT_W-1:0]                  byte_count_q;

  always_comb begin
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      for (int unsigned u = 0; u < DEMAP_TERMS; u++) llr[l][u] = saturate(scaled_q[l][u]);
    end

    case (step_scale_q.constellation)
      DEMAP_BPSK:  byte_count = DEMAP_COUNT_W'(step_scale_q.count);
      DEMAP_QPSK:  byte_count = DEMAP_COUNT_W'(step_scale_q.count) << 1;
      DEMAP_QAM16: byte_count = DEMAP_COUNT_W'(step_scale_q.count) << 2;
      default:     byte_count = DEMAP_COUNT_W'(step_scale_q.count) * DEMAP_COUNT_W'(QAM64_BITS);
    endcase

    for (int unsigned k = 0; k < DEMAP_BYTES; k++) begin
      bytes[k] = llr[k/DEMAP_TERMS][k%DEMAP_TERMS];
      case (step_scale_q.constellation)
        DEMAP_BPSK:  bytes[k] = llr[k%MAC_LANES][0];
        DEMAP_QPSK:  bytes[k] = llr[(k/2)%MAC_LANES][k%2];
        DEMAP_QAM16: ;
        default: begin
          if (k % QAM64_BITS < DEMAP_TERMS) begin
            bytes[k] = llr[(k/QAM64_BITS)%MAC_LANES][k%QAM64_BITS];
          end else begin
            bytes[k] = llr[(k/QAM64_BITS+HALF_LANES)%MAC_LANES][k%QAM64_BITS-DEMAP_TERMS];
          end
        end
      endcase
      if (k >= 32'(byte_count)) bytes[k] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_scale_q) begin
      step_byte_q  <= step_scale_q;
      bytes_q      <= bytes;
      byte_count_q <= byte_count;
    end
  end

  // ==========================================================================
  // Byte packer, t+10
  // ==========================================================================

  // The bytes of an incomplete word wait for the next step, and the last
  // step sends them with its own, padded with zero bytes. The S stream opens
  // with the first step of the operation that completes a word.
  logic         [DEMAP_COUNT_W-1:0]               fill;
  logic         [DEMAP_COUNT_W-1:0]               total;
  logic         [              2:0]               whole;
  logic         [              2:0]               count;
  llr_t         [ DEMAP_STREAM-1:0]               stream;
  llr_t         [   DEMAP_HELD-1:0]               held;
  logic         [DEMAP_COUNT_W-1:0]               fill_q;
  logic                                           unopened_q;
  llr_t         [   DEMAP_HELD-1:0]               held_q;
  logic                                           valid_word_q;
  logic                                           open_q;
  logic         [              2:0]               count_q;
  logic         [      ITCM_AW-1:0]               pc_q;
  logic         [       BANK_W-1:0]               bank_q;
  stream_desc_t                                   desc_q;
  logic         [    SUBBLOCKS-1:0][SAMPLE_W-1:0] words_q;

  always_comb begin
    fill  = step_byte_q.first ? '0 : fill_q;
    total = fill + byte_count_q;
    whole = 3'(total >> WORD_BYTE_W);
    count = whole + 3'(step_byte_q.last && (total[WORD_BYTE_W-1:0] != '0));

    for (int unsigned k = 0; k < DEMAP_STREAM; k++) begin
      stream[k] = '0;
      for (int unsigned f = 0; f <= DEMAP_HELD; f++) begin
        if ((32'(fill) == f) && (k >= f) && (k < f + DEMAP_BYTES)) begin
          stream[k] = bytes_q[(k-f)%DEMAP_BYTES];
        end
      end
      if ((k < DEMAP_HELD) && (k < 32'(fill))) stream[k] = held_q[k%DEMAP_HELD];
    end

    for (int unsigned h = 0; h < DEMAP_HELD; h++) begin
      held[h] = '0;
      for (int unsigned w = 0; w <= SUBBLOCKS; w++) begin
        if (32'(whole) == w) held[h] = stream[WORD_BYTES*w+h];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      fill_q     <= '0;
      unopened_q <= 1'b0;
    end else if (valid_byte_q) begin
      fill_q     <= step_byte_q.last ? '0 : DEMAP_COUNT_W'(total[WORD_BYTE_W-1:0]);
      unopened_q <= (step_byte_q.first || unopened_q) && (count == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_byte_q) begin
      held_q  <= held;
      open_q  <= step_byte_q.first || unopened_q;
      count_q <= count;
      pc_q    <= step_byte_q.pc;
      bank_q  <= step_byte_q.bank;
      desc_q  <= step_byte_q.desc;
      for (int unsigned w = 0; w < SUBBLOCKS; w++) words_q[w] <= stream[WORD_BYTES*w+:WORD_BYTES];
    end
  end

  // ==========================================================================
  // Valid flags, emptied by a fault
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_region_q <= 1'b0;
      valid_ctl_q    <= 1'b0;
      valid_term_q   <= 1'b0;
      valid_scale_q  <= 1'b0;
      valid_byte_q   <= 1'b0;
      valid_word_q   <= 1'b0;
    end else begin
      valid_region_q <= take;
      valid_ctl_q    <= valid_region_q;
      valid_term_q   <= valid_ctl_q;
      valid_scale_q  <= valid_term_q;
      valid_byte_q   <= valid_scale_q;
      valid_word_q   <= valid_byte_q && (count != '0);
    end
  end

  // ==========================================================================
  // Store, t+11
  // ==========================================================================
  always_comb begin
    store_o       = '0;
    store_o.valid = valid_word_q;
    store_o.open  = open_q;
    store_o.count = count_q;
    store_o.pc    = pc_q;
    store_o.bank  = bank_q;
    store_o.desc  = desc_q;
    store_o.data  = words_q;
  end

endmodule
