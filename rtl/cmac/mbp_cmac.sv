// ============================================================================
// mbp_cmac.sv  Four-lane complex MAC datapath with result FIFO
// ============================================================================

module mbp_cmac
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
  import mbp_cmac_pkg::*;
#(
    parameter bit HAS_BUTTERFLY = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Step as decided, for the twiddle lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input vstep_t step_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lane feed from the load path
    input logic                                 lane_valid_i,
    input vstep_t                               lane_step_i,
    input logic   [MAC_LANES-1:0]               lane_mask_i,
    input logic   [MAC_LANES-1:0][SAMPLE_W-1:0] lane_a_i,
    input logic   [SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b_i,
    input logic   [SUBBLOCKS-1:0][    IQ_W-1:0] lane_cross_i,

    // Butterfly A operands, and the twiddles for the load path one cycle ahead
    input  logic [BFLY_PER_STEP-1:0][SAMPLE_W-1:0] lane_bfly_a_i,
    output logic [TWIDDLE_READS-1:0][SAMPLE_W-1:0] twiddle_o,

    // Element, butterfly, dump and LLR results toward the S port
    output vstore_t store_o,

    // Saturation flags, sticky until cleared
    input  logic [MAC_LANES-1:0] acc_ovf_clear_i,
    output logic [MAC_LANES-1:0] acc_ovf_o,

    // Result FIFO registers
    input  logic               fifo_req_i,
    input  logic               fifo_we_i,
    input  logic [PAGE_AW-1:0] fifo_offset_i,
    input  logic [   XLEN-1:0] fifo_wdata_i,
    output logic               fifo_hit_o,
    output logic [   XLEN-1:0] fifo_rdata_o,
    output logic               irq_fifo_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mac_ctl_t decode(input vstep_t step);
    mac_ctl_t ctl;
    ctl.kind       = (step.op == 7'(MAC_DEMAP)) ? MAC_KIND_DEMAP : mac_kind_e'(step.op[2:0]);
    ctl.accumulate = (step.op == 7'(MAC_CMAC)) || (step.op == 7'(MAC_MAG2));
    ctl.square     = (step.op == 7'(MAC_MAG2)) || (step.op == 7'(MAC_SEARCH));
    ctl.conj       = step.conj;
    ctl.shift      = step.operand[VOPND_PSHIFT_W-1:0];
    return ctl;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Twiddles, looked up while the step's data is read
  // ==========================================================================
  // Read by the bound checker without the butterfly
  /* verilator lint_off UNUSEDSIGNAL */
  logic twiddle_load;
  logic quad_twiddle_load;
  /* verilator lint_on UNUSEDSIGNAL */

  if (HAS_BUTTERFLY) begin : g_twiddle
    localparam int unsigned LOOKUP_DEPTH = BANK_READ_LATENCY + 1;

    logic [BFLY_PER_STEP-1:0][TWIDDLE_AW-1:0] index_next;
    logic [    BFLY4_K_W-1:0]                 quad_number;
    logic [    BFLY4_K_W-1:0]                 quad_reversed;
    logic [    BFLY4_K_W-1:0]                 quad_keep;
    logic                                     quad_k_valid_q;
    logic [    BFLY4_K_W-1:0]                 quad_k_q;
    logic [   TWIDDLE_AW-1:0]                 quad_double;
    logic [ LOOKUP_DEPTH-1:0]                 index_valid_q;
    logic [ LOOKUP_DEPTH-1:0]                 quad_valid_q;
    logic [BFLY_PER_STEP-1:0][TWIDDLE_AW-1:0] index_q        [LOOKUP_DEPTH];
    logic [    BFLY4_K_W-1:0]                 third_q        [LOOKUP_DEPTH];
    logic [TWIDDLE_READS-1:0][  SAMPLE_W-1:0] rom_word;

    // k = rev_s(n mod 2^s) x 2^(9-s) keeps the top s bits of the 9-bit reversal
    always_comb begin
      for (int unsigned b = 0; b < BFLY_PER_STEP; b++) begin
        logic [TWIDDLE_AW-1:0] number;
        logic [TWIDDLE_AW-1:0] reversed;
        logic [TWIDDLE_AW-1:0] keep;
        number = step_i.bfly_base + step_i.index[TWIDDLE_AW-1:0] + TWIDDLE_AW'(b);
        for (int unsigned i = 0; i < TWIDDLE_AW; i++) reversed[i] = number[TWIDDLE_AW-1-i];
        keep = ~((TWIDDLE_AW'(1) << (VOPND_STAGE_W'(TWIDDLE_AW) - step_i.operand[VOPND_STAGE_W-1:0])) -
                 TWIDDLE_AW'(1));
        index_next[b] = reversed & keep;
      end
    end

    // Radix-4 k = rev_s((n0 + g) mod 2^s) x 2^(8-s) on 8 bits. The step's
    // own butterfly g is formed a cycle later than a radix-2 step's lanes, so
    // k enters the lookup one cycle late. The third read looks up W(3k) by k
    // in a table of its own, so only 2k is formed.
    always_comb begin
      quad_number = step_i.bfly_base[BFLY4_K_W-1:0] + step_i.index[BFLY4_K_W-1:0];
      for (int unsigned i = 0; i < BFLY4_K_W; i++) begin
        quad_reversed[i] = quad_number[BFLY4_K_W-1-i];
      end
      quad_keep = ~((BFLY4_K_W'(1) << (VOPND_STAGE_W'(BFLY4_K_W) -
                                       step_i.operand[VOPND_STAGE_W-1:0])) - BFLY4_K_W'(1));
    end

    always_ff @(posedge clk_i) begin
      quad_k_q <= quad_reversed & quad_keep;
    end

    assign quad_double = {quad_k_q, 1'b0};

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        quad_k_valid_q <= 1'b0;
        index_valid_q  <= '0;
        quad_valid_q   <= '0;
      end else begin
        quad_k_valid_q <= step_i.valid && !flush_i && (step_i.op == 7'(MAC_BFLY4));
        index_valid_q <= {
          index_valid_q[LOOKUP_DEPTH-2:0], step_i.valid && !flush_i && (step_i.op == 7'(MAC_BFLY))
        };
        quad_valid_q <= {quad_valid_q[LOOKUP_DEPTH-2:0], quad_k_valid_q && !flush_i};
      end
    end

    // A radix-2 step and a radix-4 k never enter in one cycle, because the
    // start rule puts a cycle between operations
    always_ff @(posedge clk_i) begin
      if (quad_k_valid_q) begin
        index_q[0] <= {quad_double, TWIDDLE_AW'(quad_k_q)};
      end else begin
        index_q[0] <= index_next;
      end
      third_q[0] <= quad_k_q;
      for (int unsigned i = 1; i < LOOKUP_DEPTH; i++) begin
        index_q[i] <= index_q[i-1];
        third_q[i] <= third_q[i-1];
      end
    end

    for (genvar r = 0; r < BFLY_PER_STEP; r++) begin : g_rom
      mbp_cmac_twiddle u_rom (
          .index_i  (index_q[LOOKUP_DEPTH-1][r]),
          .twiddle_o(rom_word[r])
      );
    end

    mbp_cmac_twiddle_triple u_rom_triple (
        .index_i  (third_q[LOOKUP_DEPTH-1]),
        .twiddle_o(rom_word[TWIDDLE_READS-1])
    );

    assign twiddle_o         = rom_word;
    assign twiddle_load      = index_valid_q[LOOKUP_DEPTH-1];
    assign quad_twiddle_load = quad_valid_q[LOOKUP_DEPTH-1];
  end else begin : g_no_twiddle
    // The step record feeds only the twiddle lookup
    /* verilator lint_off UNUSEDSIGNAL */
    vstep_t step_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign step_unused       = step_i;
    assign twiddle_o         = '0;
    assign twiddle_load      = 1'b0;
    assign quad_twiddle_load = 1'b0;
  end

  // ==========================================================================
  // Stage 1 operands
  // ==========================================================================

  // The load path holds the multiplier operands, so the products start from
  // registers. Lanes 2b and 2b+1 both form butterfly b, one with the sum, one
  // with the difference. A radix-4 butterfly multiplies x1, x2 and x3 in
  // lanes 1 to 3, and lanes 0 and 2 both take its x0.
  mac_ctl_t                               ctl_0;
  logic     [MAC_LANES-1:0]               active_0;
  logic     [MAC_LANES-1:0][SAMPLE_W-1:0] operand_a;

  assign ctl_0    = decode(lane_step_i);
  assign active_0 = lane_mask_i;

  always_comb begin
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      operand_a[l] = lane_a_i[l];
      if (HAS_BUTTERFLY && (ctl_0.kind == MAC_KIND_BFLY)) operand_a[l] = lane_bfly_a_i[l/2];
      if (HAS_BUTTERFLY && (ctl_0.kind == MAC_KIND_BFLY4)) operand_a[l] = lane_bfly_a_i[0];
    end
  end

  // ==========================================================================
  // Stage controls
  // ==========================================================================
  logic                      valid_1_q;
  logic                      valid_2_q;
  logic                      valid_3_q;
  mac_ctl_t                  ctl_1_q;
  // Stage 3 reads only the kind and the accumulate flag
  /* verilator lint_off UNUSEDSIGNAL */
  mac_ctl_t                  ctl_2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  mac_kind_e                 kind_3_q;
  logic                      conj_3_q;
  vstep_t                    step_1_q;
  vstep_t                    step_2_q;
  vstep_t                    step_3_q;
  logic      [MAC_LANES-1:0] active_1_q;
  logic      [MAC_LANES-1:0] active_2_q;
  logic      [MAC_LANES-1:0] acc_enable_q;
  logic                      acc_clear_q;
  logic                      dump_q;

  // The clear is held in reset, so the accumulators, which have no reset of
  // their own, are cleared by every hard or core reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_1_q    <= 1'b0;
      valid_2_q    <= 1'b0;
      valid_3_q    <= 1'b0;
      acc_enable_q <= '0;
      acc_clear_q  <= 1'b1;
      dump_q       <= 1'b0;
    end else begin
      valid_1_q <= lane_valid_i;
      valid_2_q <= valid_1_q;
      valid_3_q <= valid_2_q;

      // Enables and clears for the update one cycle ahead. A dump clears the
      // accumulators in the cycle after the period's last update, merged with
      // the next step's update.
      acc_enable_q <= (valid_1_q && ctl_1_q.accumulate) ? active_1_q : '0;
      acc_clear_q <= (valid_1_q && ctl_1_q.accumulate && step_1_q.clear) ||
                     (valid_2_q && ctl_2_q.accumulate && step_2_q.dump);
      dump_q <= valid_2_q && ctl_2_q.accumulate && step_2_q.dump;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid_i) begin
      ctl_1_q    <= ctl_0;
      step_1_q   <= lane_step_i;
      active_1_q <= active_0;
    end
    if (valid_1_q) begin
      ctl_2_q    <= ctl_1_q;
      step_2_q   <= step_1_q;
      active_2_q <= active_1_q;
    end
    if (valid_2_q) begin
      kind_3_q <= ctl_2_q.kind;
      conj_3_q <= ctl_2_q.conj;
      step_3_q <= step_2_q;
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  prod_t [MAC_LANES-1:0]               scale;
  acc_t  [MAC_LANES-1:0]               acc_re;
  acc_t  [MAC_LANES-1:0]               acc_im;
  logic  [MAC_LANES-1:0]               lane_ovf;
  logic  [MAC_LANES-1:0][   MAG_W-1:0] magnitude;
  logic  [MAC_LANES-1:0][SAMPLE_W-1:0] result;
  wide_t [MAC_LANES-1:0]               term_re;
  wide_t [MAC_LANES-1:0]               term_im;
  wide_t [MAC_LANES-1:0]               sum_re;
  wide_t [MAC_LANES-1:0]               sum_im;

  for (genvar l = 0; l < MAC_LANES; l++) begin : g_lane
    // Lane 0 adds t2 from lane 2, lanes 1 and 3 pair t1 and t3
    localparam int unsigned PEER = (l == 0) ? 2 : (l == 1) ? 3 : (l == 3) ? 1 : 0;

    mbp_cmac_lane #(
        .HAS_BUTTERFLY(HAS_BUTTERFLY),
        .LANE         (l)
    ) u_lane (
        .clk_i       (clk_i),
        .load_1_i    (lane_valid_i && active_0[l]),
        .x_i         (lane_a_i[l]),
        .y_i         (lane_b_i[l]),
        .cross_i     (lane_cross_i[l]),
        .a_i         (operand_a[l]),
        .load_2_i    (valid_1_q && active_1_q[l]),
        .ctl_2_i     (ctl_1_q),
        .load_3_i    (valid_2_q && active_2_q[l]),
        .peer_re_i   (term_re[PEER]),
        .peer_im_i   (term_im[PEER]),
        .term_re_o   (term_re[l]),
        .term_im_o   (term_im[l]),
        .scale_o     (scale[l]),
        .sum_re_o    (sum_re[l]),
        .sum_im_o    (sum_im[l]),
        .acc_enable_i(acc_enable_q[l]),
        .acc_clear_i (acc_clear_q),
        .acc_re_o    (acc_re[l]),
        .acc_im_o    (acc_im[l]),
        .acc_ovf_o   (lane_ovf[l]),
        .magnitude_o (magnitude[l]),
        .result_o    (result[l])
    );
  end

  // Set wins over a clear in the same cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_ovf_o <= '0;
    end else begin
      acc_ovf_o <= (acc_ovf_o & ~acc_ovf_clear_i) | lane_ovf;
    end
  end

  // ==========================================================================
  // Element results
  // ==========================================================================
  vstore_t element_store;
  logic    element_kind;

  // BFLY4 and DEMAP store through their own paths
  assign element_kind = (kind_3_q != MAC_KIND_BFLY4) && (kind_3_q != MAC_KIND_DEMAP);

  always_comb begin
    element_store       = '0;
    element_store.valid = valid_3_q && step_3_q.store && element_kind;
    element_store.open  = step_3_q.first;
    element_store.count = (kind_3_q == MAC_KIND_BFLY) ? step_3_q.count << 1 : step_3_q.count;
    element_store.pc    = step_3_q.pc;
    element_store.bank  = step_3_q.bank_s;
    element_store.desc  = step_3_q.desc_s;
    element_store.data  = result;
  end

  // ==========================================================================
  // Radix-4 second additions and quarter scaling
  // ==========================================================================
  vstore_t quad_store;

  if (HAS_BUTTERFLY) begin : g_quad_out
    logic                                 valid_4_q;
    // Only the store fields of the step are read
    /* verilator lint_off UNUSEDSIGNAL */
    vstep_t                               step_4_q;
    /* verilator lint_on UNUSEDSIGNAL */
    wide_t  [SUBBLOCKS-1:0]               out_re_q;
    wide_t  [SUBBLOCKS-1:0]               out_im_q;
    wide_t  [SUBBLOCKS-1:0]               out_re;
    wide_t  [SUBBLOCKS-1:0]               out_im;
    logic   [SUBBLOCKS-1:0][SAMPLE_W-1:0] rounded;

    // sat16(rnd(value / 2^17)), round half to even
    function automatic part_t quarter(input wide_t value);
      logic signed [WIDE_W-BFLY4_SHIFT:0] scaled;
      logic                               up;
      up = value[BFLY4_SHIFT-1] && ((value[BFLY4_SHIFT-2:0] != '0) || value[BFLY4_SHIFT]);
      scaled = (WIDE_W - BFLY4_SHIFT + 1)'(value >>> BFLY4_SHIFT) + (WIDE_W - BFLY4_SHIFT + 1)'(up);
      if (scaled > (WIDE_W - BFLY4_SHIFT + 1)'(32767)) return part_t'(32767);
      if (scaled < -(WIDE_W - BFLY4_SHIFT + 1)'(32768)) return part_t'(-32768);
      return scaled[IQ_W-1:0];
    endfunction

    // Stored order X0, X2, X1, X3 from u0, v0, u1, v1 in lanes 0 to 3.
    // X1 = u1 - i v1 and X3 = u1 + i v1, swapped by CONJ. The sums fit in
    // the lanes' width, so no bit is lost.
    always_comb begin
      out_re[0] = add_select(sum_re[0], sum_re[1], 1'b0);
      out_im[0] = add_select(sum_im[0], sum_im[1], 1'b0);
      out_re[1] = add_select(sum_re[0], sum_re[1], 1'b1);
      out_im[1] = add_select(sum_im[0], sum_im[1], 1'b1);
      out_re[2] = add_select(sum_re[2], sum_im[3], conj_3_q);
      out_im[2] = add_select(sum_im[2], sum_re[3], !conj_3_q);
      out_re[3] = add_select(sum_re[2], sum_im[3], !conj_3_q);
      out_im[3] = add_select(sum_im[2], sum_re[3], conj_3_q);
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_4_q <= 1'b0;
      end else begin
        valid_4_q <= valid_3_q && (kind_3_q == MAC_KIND_BFLY4);
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_3_q && (kind_3_q == MAC_KIND_BFLY4)) begin
        step_4_q <= step_3_q;
        out_re_q <= out_re;
        out_im_q <= out_im;
      end
    end

    for (genvar i = 0; i < SUBBLOCKS; i++) begin : g_round
      assign rounded[i] = {quarter(out_re_q[i]), quarter(out_im_q[i])};
    end

    always_comb begin
      quad_store       = '0;
      quad_store.valid = valid_4_q && step_4_q.store;
      quad_store.open  = step_4_q.first;
      quad_store.count = 3'(SUBBLOCKS);
      quad_store.pc    = step_4_q.pc;
      quad_store.bank  = step_4_q.bank_s;
      quad_store.desc  = step_4_q.desc_s;
      quad_store.data  = rounded;
    end
  end else begin : g_no_quad_out
    // The stage 3 sums and the conjugate flag serve only the radix-4 path
    /* verilator lint_off UNUSEDSIGNAL */
    wide_t sum_unused;
    logic  conj_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign sum_unused  = sum_re[0] ^ sum_im[0] ^ sum_re[1] ^ sum_im[1] ^ sum_re[2] ^ sum_im[2] ^
                         sum_re[3] ^ sum_im[3];
    assign conj_unused = conj_3_q;
    assign quad_store = '0;
  end

  // ==========================================================================
  // Dumps
  // ==========================================================================
  vstore_t dump_store;

  mbp_cmac_dump u_dump (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .dump_i  (dump_q),
      .step_i  (step_3_q),
      .acc_re_i(acc_re),
      .acc_im_i(acc_im),
      .store_o (dump_store)
  );

  // ==========================================================================
  // Soft-bit demapper
  // ==========================================================================
  vstore_t demap_store;

  mbp_cmac_demap u_demap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .lane_valid_i  (lane_valid_i && (ctl_0.kind == MAC_KIND_DEMAP)),
      .lane_step_i   (lane_step_i),
      .step_1_i      (step_1_q),
      .step_2_i      (step_2_q),
      .step_3_i      (step_3_q),
      .lane_x_i      (lane_a_i),
      .weighted_re_i (term_re),
      .weighted_im_i (term_im),
      .weighted_amp_i(scale),
      .store_o       (demap_store)
  );

  // Element results, butterflies, dumps and LLR words never meet, because
  // the start rule keeps stores of successive operations apart on the S port
  assign store_o = dump_store.valid ? dump_store :
                   quad_store.valid ? quad_store :
                   demap_store.valid ? demap_store : element_store;

  // ==========================================================================
  // Search and result FIFO
  // ==========================================================================

  // A fault in cycle F keeps the pushes of F and F+1, whose operations
  // retire. Later pushes come from data that the fault cut off.
  localparam int unsigned FAULT_AGE = 4;

  logic  [FAULT_AGE-1:0] fault_age_q;
  logic                  push_allow;
  logic                  push;
  peak_t                 peak;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_age_q <= '0;
    end else begin
      fault_age_q <= {fault_age_q[FAULT_AGE-2:0], flush_i};
    end
  end

  assign push_allow = (fault_age_q[FAULT_AGE-1:1] == '0);

  mbp_cmac_search u_search (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_2_q && (ctl_2_q.kind == MAC_KIND_SEARCH)),
      .first_i     (step_2_q.first),
      .last_i      (step_2_q.last),
      .index_i     (step_2_q.index[INDEX_W-1:0]),
      .mask_i      (active_2_q),
      .magnitude_i (magnitude),
      .push_allow_i(push_allow),
      .push_o      (push),
      .peak_o      (peak)
  );

  // The level and overflow bit are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  logic                    fifo_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  mbp_cmac_fifo u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .peak_i      (peak),
      .reg_req_i   (fifo_req_i),
      .reg_we_i    (fifo_we_i),
      .reg_offset_i(fifo_offset_i),
      .reg_wdata_i (fifo_wdata_i),
      .reg_hit_o   (fifo_hit_o),
      .reg_rdata_o (fifo_rdata_o),
      .level_o     (fifo_level),
      .overflow_o  (fifo_overflow),
      .dropped_o   (irq_fifo_o)
  );

endmodule
