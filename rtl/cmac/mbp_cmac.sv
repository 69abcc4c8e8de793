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

    // Butterfly A operands, and the twiddles for the load path one cycle ahead
    input  logic [BFLY_PER_STEP-1:0][SAMPLE_W-1:0] lane_bfly_a_i,
    output logic [BFLY_PER_STEP-1:0][SAMPLE_W-1:0] twiddle_o,

    // Element results and dump results toward the S port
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
    ctl.kind       = mac_kind_e'(step.op[2:0]);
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
  /* verilator lint_on UNUSEDSIGNAL */

  if (HAS_BUTTERFLY) begin : g_twiddle
    localparam int unsigned LOOKUP_DEPTH = BANK_READ_LATENCY + 1;

    logic [BFLY_PER_STEP-1:0][TWIDDLE_AW-1:0] index_next;
    logic [ LOOKUP_DEPTH-1:0]                 index_valid_q;
    logic [BFLY_PER_STEP-1:0][TWIDDLE_AW-1:0] index_q       [LOOKUP_DEPTH];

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

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        index_valid_q <= '0;
      end else begin
        index_valid_q <= {
          index_valid_q[LOOKUP_DEPTH-2:0], step_i.valid && !flush_i && (step_i.op == 7'(MAC_BFLY))
        };
      end
    end

    always_ff @(posedge clk_i) begin
      index_q[0] <= index_next;
      for (int unsigned i = 1; i < LOOKUP_DEPTH; i++) index_q[i] <= index_q[i-1];
    end

    for (genvar b = 0; b < BFLY_PER_STEP; b++) begin : g_rom
      mbp_cmac_twiddle u_rom (
          .index_i  (index_q[LOOKUP_DEPTH-1][b]),
          .twiddle_o(twiddle_o[b])
      );
    end

    assign twiddle_load = index_valid_q[LOOKUP_DEPTH-1];
  end else begin : g_no_twiddle
    // The step record feeds only the twiddle lookup
    /* verilator lint_off UNUSEDSIGNAL */
    vstep_t step_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign step_unused  = step_i;
    assign twiddle_o    = '0;
    assign twiddle_load = 1'b0;
  end

  // ==========================================================================
  // Stage 1 operands
  // ==========================================================================

  // The load path holds the multiplier operands, so the products start from
  // registers. Lanes 2b and 2b+1 both form butterfly b, one with the sum, one
  // with the difference.
  mac_ctl_t                               ctl_0;
  logic     [MAC_LANES-1:0]               active_0;
  logic     [MAC_LANES-1:0][SAMPLE_W-1:0] operand_a;

  assign ctl_0    = decode(lane_step_i);
  assign active_0 = lane_mask_i;

  always_comb begin
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      operand_a[l] = lane_a_i[l];
      if (HAS_BUTTERFLY && (ctl_0.kind == MAC_KIND_BFLY)) operand_a[l] = lane_bfly_a_i[l/2];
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
      step_3_q <= step_2_q;
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  acc_t [MAC_LANES-1:0]               acc_re;
  acc_t [MAC_LANES-1:0]               acc_im;
  logic [MAC_LANES-1:0]               lane_ovf;
  logic [MAC_LANES-1:0][   MAG_W-1:0] magnitude;
  logic [MAC_LANES-1:0][SAMPLE_W-1:0] result;

  for (genvar l = 0; l < MAC_LANES; l++) begin : g_lane
    mbp_cmac_lane #(
        .HAS_BUTTERFLY(HAS_BUTTERFLY),
        .ODD_LANE     (l % 2 == 1)
    ) u_lane (
        .clk_i       (clk_i),
        .load_1_i    (lane_valid_i && active_0[l]),
        .x_i         (lane_a_i[l]),
        .y_i         (lane_b_i[l]),
        .a_i         (operand_a[l]),
        .load_2_i    (valid_1_q && active_1_q[l]),
        .ctl_2_i     (ctl_1_q),
        .load_3_i    (valid_2_q && active_2_q[l]),
        .bfly_3_i    (ctl_2_q.kind == MAC_KIND_BFLY),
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

  always_comb begin
    element_store       = '0;
    element_store.valid = valid_3_q && step_3_q.store;
    element_store.open  = step_3_q.first;
    element_store.count = (kind_3_q == MAC_KIND_BFLY) ? step_3_q.count << 1 : step_3_q.count;
    element_store.pc    = step_3_q.pc;
    element_store.bank  = step_3_q.bank_s;
    element_store.desc  = step_3_q.desc_s;
    element_store.data  = result;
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

  // Element results and dumps never meet, because the start rule keeps
  // stores of successive operations apart on the S port
  assign store_o = dump_store.valid ? dump_store : element_store;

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
