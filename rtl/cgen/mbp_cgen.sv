// ============================================================================
// mbp_cgen.sv  Code generator with eight contexts and its register page
// ============================================================================

module mbp_cgen
  import mbp_pkg::*;
  import mbp_cgen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mbp_regbus_if.slave bus,
    mbp_code_if.gen     code
);

  localparam int unsigned CTX_FIELD_LSB = 6;
  localparam int unsigned PAGE_USED_W = CTX_FIELD_LSB + CTX_W;

  // ==========================================================================
  // Register decode
  // ==========================================================================
  logic  [PAGE_AW-1:0] offset;
  logic  [  CTX_W-1:0] bus_ctx;
  creg_e               bus_reg;
  logic                known;

  assign offset  = bus.addr[PAGE_AW-1:0];
  assign bus_ctx = offset[CTX_FIELD_LSB+:CTX_W];

  always_comb begin
    known   = (offset[PAGE_AW-1:PAGE_USED_W] == '0);
    bus_reg = CREG_POLY_A;
    unique case (offset[CTX_FIELD_LSB-1:0])
      CGEN_POLY_A:  bus_reg = CREG_POLY_A;
      CGEN_POLY_B:  bus_reg = CREG_POLY_B;
      CGEN_STATE_A: bus_reg = CREG_STATE_A;
      CGEN_STATE_B: bus_reg = CREG_STATE_B;
      CGEN_MASK_AI: bus_reg = CREG_MASK_AI;
      CGEN_MASK_BI: bus_reg = CREG_MASK_BI;
      CGEN_MASK_AQ: bus_reg = CREG_MASK_AQ;
      CGEN_MASK_BQ: bus_reg = CREG_MASK_BQ;
      CGEN_OVSF:    bus_reg = CREG_OVSF;
      CGEN_JUMP_A:  bus_reg = CREG_JUMP_A;
      CGEN_JUMP_B:  bus_reg = CREG_JUMP_B;
      CGEN_JUMP_N:  bus_reg = CREG_JUMP_N;
      CGEN_CFG:     bus_reg = CREG_CFG;
      default:      known = 1'b0;
    endcase
  end

  assign bus.err = bus.req && !known;

  // ==========================================================================
  // Write pipeline
  // ==========================================================================

  // A write made in cycle m is applied at the end of m+2, so the steps of
  // m+1 and m+2 still use and advance the old settings.
  cwrite_t write_1_q;
  cwrite_t write_2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_1_q.valid <= 1'b0;
      write_2_q.valid <= 1'b0;
    end else begin
      write_1_q.valid <= bus.req && bus.we && known;
      write_2_q.valid <= write_1_q.valid;
    end
  end

  // A polynomial write carries its degree mask and alignment shift
  lfsr_t bus_low;

  assign bus_low = low_mask(bus.wdata[LFSR_W-1:0]);

  always_ff @(posedge clk_i) begin
    write_1_q.ctx   <= bus_ctx;
    write_1_q.creg  <= bus_reg;
    write_1_q.data  <= bus.wdata;
    write_1_q.low   <= bus_low;
    write_1_q.shift <= align_shift(bus_low);
    write_2_q.ctx   <= write_1_q.ctx;
    write_2_q.creg  <= write_1_q.creg;
    write_2_q.data  <= write_1_q.data;
    write_2_q.low   <= write_1_q.low;
    write_2_q.shift <= write_1_q.shift;
  end

  // The inverse series of a written polynomial, for the jumps
  series_t write_2_series_q;

  always_ff @(posedge clk_i) begin
    write_2_series_q <=
        inverse_series(aligned_q(write_1_q.data[LFSR_W-1:0], write_1_q.low, write_1_q.shift));
  end

  // Jump polynomials are only read by jumps, so they are kept as written
  lfsr_t [NUM_CTX-1:0] jump_a_q;
  lfsr_t [NUM_CTX-1:0] jump_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      jump_a_q <= '0;
      jump_b_q <= '0;
    end else if (bus.req && bus.we && known) begin
      if (bus_reg == CREG_JUMP_A) jump_a_q[bus_ctx] <= bus.wdata[LFSR_W-1:0];
      if (bus_reg == CREG_JUMP_B) jump_b_q[bus_ctx] <= bus.wdata[LFSR_W-1:0];
    end
  end

  // ==========================================================================
  // Contexts
  // ==========================================================================
  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  lfsr_t    [NUM_CTX-1:0] low_a;
  lfsr_t    [NUM_CTX-1:0] low_b;
  shift_t   [NUM_CTX-1:0] shift_a;
  shift_t   [NUM_CTX-1:0] shift_b;
  series_t  [NUM_CTX-1:0] series_a;
  series_t  [NUM_CTX-1:0] series_b;
  lfsr_t    [NUM_CTX-1:0] state_a;
  lfsr_t    [NUM_CTX-1:0] state_b;
  ovsf_t    [NUM_CTX-1:0] counter;

  logic     [NUM_CTX-1:0] land_sel;
  lfsr_t                  land_a;
  lfsr_t                  land_b;
  ovsf_t                  land_chips;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    mbp_cgen_ctx u_ctx (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .advance_i     (code.advance),
        .count_i       (code.count),
        .write_i       (write_2_q.valid && (write_2_q.ctx == CTX_W'(c))),
        .write_reg_i   (write_2_q.creg),
        .write_data_i  (write_2_q.data[WRITE_W-1:0]),
        .write_low_i   (write_2_q.low),
        .write_shift_i (write_2_q.shift),
        .write_series_i(write_2_series_q),
        .jump_i        (land_sel[c]),
        .jump_state_a_i(land_a),
        .jump_state_b_i(land_b),
        .jump_chips_i  (land_chips),
        .chip_o        (code.chip[c]),
        .cfg_o         (ctx_cfg[c]),
        .low_a_o       (low_a[c]),
        .low_b_o       (low_b[c]),
        .shift_a_o     (shift_a[c]),
        .shift_b_o     (shift_b[c]),
        .series_a_o    (series_a[c]),
        .series_b_o    (series_b[c]),
        .state_a_o     (state_a[c]),
        .state_b_o     (state_b[c]),
        .counter_o     (counter[c])
    );
  end

  assign code.present = 1'b1;

  // ==========================================================================
  // Settings as written
  // ==========================================================================

  // Reads see the writes of m-1 and m-2 that are still on their way
  ctx_cfg_t view;

  always_comb begin
    view = ctx_cfg[bus_ctx];
    for (int unsigned age = 2; age >= 1; age--) begin
      logic  valid;
      creg_e creg;
      lfsr_t data;
      valid = (age == 2) ? (write_2_q.valid && (write_2_q.ctx == bus_ctx)) :
          (write_1_q.valid && (write_1_q.ctx == bus_ctx));
      creg = (age == 2) ? write_2_q.creg : write_1_q.creg;
      data = (age == 2) ? write_2_q.data[LFSR_W-1:0] : write_1_q.data[LFSR_W-1:0];
      if (valid) begin
        unique case (creg)
          CREG_POLY_A: view.poly_a = data;
          CREG_POLY_B: view.poly_b = data;
          CREG_MASK_AI: view.mask_ai = data;
          CREG_MASK_BI: view.mask_bi = data;
          CREG_MASK_AQ: view.mask_aq = data;
          CREG_MASK_BQ: view.mask_bq = data;
          CREG_OVSF: begin
            view.code   = data[OVSF_CODE_LSB+:OVSF_W];
            view.log_sf = data[OVSF_LOG_SF_LSB+:LOG_SF_W];
          end
          CREG_CFG: view.cfg = data[CFG_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Jumps
  // ==========================================================================

  // A jump uses the settings written before its own write. The inverse
  // series of a polynomial written in the cycle before is formed during the
  // jump's write cycle, so it joins the plan one cycle later.
  logic      jump_start;
  jump_src_t early_src_a;
  jump_src_t early_src_b;
  logic      series_late_a;
  logic      series_late_b;

  assign jump_start = bus.req && bus.we && known && (bus_reg == CREG_JUMP_N);

  always_comb begin
    early_src_a.poly   = ctx_cfg[bus_ctx].poly_a;
    early_src_a.low    = low_a[bus_ctx];
    early_src_a.shift  = shift_a[bus_ctx];
    early_src_a.fib    = ctx_cfg[bus_ctx].cfg[CFG_FIB_A];
    early_src_a.series = series_a[bus_ctx];
    early_src_b.poly   = ctx_cfg[bus_ctx].poly_b;
    early_src_b.low    = low_b[bus_ctx];
    early_src_b.shift  = shift_b[bus_ctx];
    early_src_b.fib    = ctx_cfg[bus_ctx].cfg[CFG_FIB_B];
    early_src_b.series = series_b[bus_ctx];
    series_late_a      = 1'b0;
    series_late_b      = 1'b0;
    for (int unsigned age = 2; age >= 1; age--) begin
      cwrite_t pending;
      pending = (age == 2) ? write_2_q : write_1_q;
      if (pending.valid && (pending.ctx == bus_ctx)) begin
        unique case (pending.creg)
          CREG_POLY_A: begin
            early_src_a.poly  = pending.data[LFSR_W-1:0];
            early_src_a.low   = pending.low;
            early_src_a.shift = pending.shift;
            if (age == 2) early_src_a.series = write_2_series_q;
            series_late_a = (age == 1);
          end
          CREG_POLY_B: begin
            early_src_b.poly  = pending.data[LFSR_W-1:0];
            early_src_b.low   = pending.low;
            early_src_b.shift = pending.shift;
            if (age == 2) early_src_b.series = write_2_series_q;
            series_late_b = (age == 1);
          end
          CREG_CFG: begin
            early_src_a.fib = pending.data[CFG_FIB_A];
            early_src_b.fib = pending.data[CFG_FIB_B];
          end
          default: ;
        endcase
      end
    end
  end

  mbp_cgen_jump u_jump (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (jump_start),
      .ctx_i          (bus_ctx),
      .chips_i        (bus.wdata[OVSF_W-1:0]),
      .src_a_i        (early_src_a),
      .src_b_i        (early_src_b),
      .jump_a_i       (jump_a_q[bus_ctx]),
      .jump_b_i       (jump_b_q[bus_ctx]),
      .series_late_a_i(series_late_a),
      .series_late_b_i(series_late_b),
      .late_series_i  (write_2_series_q),
      .advance_i      (code.advance),
      .count_i        (code.count),
      .land_sel_o     (land_sel),
      .state_a_i      (state_a),
      .state_b_i      (state_b),
      .state_a_o      (land_a),
      .state_b_o      (land_b),
      .chips_o        (land_chips)
  );

  // ==========================================================================
  // Reads
  // ==========================================================================

  // State and chip counter read as a step of this cycle starts from them,
  // other registers as written from the next cycle on
  logic [XLEN-1:0] rdata_d;
  logic [XLEN-1:0] rdata_q;

  always_comb begin
    rdata_d = '0;
    unique case (bus_reg)
      CREG_POLY_A:  rdata_d = XLEN'(view.poly_a);
      CREG_POLY_B:  rdata_d = XLEN'(view.poly_b);
      CREG_STATE_A: rdata_d = XLEN'(state_a[bus_ctx]);
      CREG_STATE_B: rdata_d = XLEN'(state_b[bus_ctx]);
      CREG_MASK_AI: rdata_d = XLEN'(view.mask_ai);
      CREG_MASK_BI: rdata_d = XLEN'(view.mask_bi);
      CREG_MASK_AQ: rdata_d = XLEN'(view.mask_aq);
      CREG_MASK_BQ: rdata_d = XLEN'(view.mask_bq);
      CREG_OVSF: begin
        rdata_d[OVSF_CODE_LSB+:OVSF_W]     = view.code;
        rdata_d[OVSF_LOG_SF_LSB+:LOG_SF_W] = view.log_sf;
        rdata_d[OVSF_COUNT_LSB+:OVSF_W]    = counter[bus_ctx];
      end
      CREG_JUMP_A:  rdata_d = XLEN'(jump_a_q[bus_ctx]);
      CREG_JUMP_B:  rdata_d = XLEN'(jump_b_q[bus_ctx]);
      CREG_CFG:     rdata_d = XLEN'(view.cfg);
      default:      rdata_d = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (bus.req && !bus.we) begin
      rdata_q <= known ? rdata_d : '0;
    end
  end

  assign bus.rdata = rdata_q;

endmodule
