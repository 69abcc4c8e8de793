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

  always_ff @(posedge clk_i) begin
    write_1_q.ctx  <= bus_ctx;
    write_1_q.creg <= bus_reg;
    write_1_q.data <= bus.wdata;
    write_2_q.ctx  <= write_1_q.ctx;
    write_2_q.creg <= write_1_q.creg;
    write_2_q.data <= write_1_q.data;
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

  // Settings as written, before they take effect
  function automatic ctx_cfg_t written(input ctx_cfg_t base, input cwrite_t write,
                                       input logic [CTX_W-1:0] ctx);
    ctx_cfg_t view;
    view = base;
    if (write.valid && (write.ctx == ctx)) begin
      unique case (write.creg)
        CREG_POLY_A: view.poly_a = write.data[LFSR_W-1:0];
        CREG_POLY_B: view.poly_b = write.data[LFSR_W-1:0];
        CREG_MASK_AI: view.mask_ai = write.data[LFSR_W-1:0];
        CREG_MASK_BI: view.mask_bi = write.data[LFSR_W-1:0];
        CREG_MASK_AQ: view.mask_aq = write.data[LFSR_W-1:0];
        CREG_MASK_BQ: view.mask_bq = write.data[LFSR_W-1:0];
        CREG_OVSF: begin
          view.code   = write.data[OVSF_CODE_LSB+:OVSF_W];
          view.log_sf = write.data[OVSF_LOG_SF_LSB+:LOG_SF_W];
        end
        CREG_CFG: view.cfg = write.data[CFG_W-1:0];
        default: ;
      endcase
    end
    return view;
  endfunction

  // ==========================================================================
  // Contexts
  // ==========================================================================
  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  lfsr_t    [NUM_CTX-1:0] state_a;
  lfsr_t    [NUM_CTX-1:0] state_b;
  ovsf_t    [NUM_CTX-1:0] counter;
  lfsr_t    [NUM_CTX-1:0] next_a;
  lfsr_t    [NUM_CTX-1:0] next_b;

  logic                   land;
  logic     [  CTX_W-1:0] land_ctx;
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
        .jump_i        (land && (land_ctx == CTX_W'(c))),
        .jump_state_a_i(land_a),
        .jump_state_b_i(land_b),
        .jump_count_i  (land_chips),
        .chip_o        (code.chip[c]),
        .cfg_o         (ctx_cfg[c]),
        .state_a_o     (state_a[c]),
        .state_b_o     (state_b[c]),
        .counter_o     (counter[c]),
        .next_a_o      (next_a[c]),
        .next_b_o      (next_b[c])
    );
  end

  assign code.present = 1'b1;

  // ==========================================================================
  // Jumps
  // ==========================================================================

  // A jump written in m uses the settings written before m. Those of m-1 are
  // still in the pipeline while the rows are built in m+1.
  logic              jump_start;
  lfsr_t             jump_poly_a;
  lfsr_t             jump_poly_b;
  logic  [CFG_W-1:0] jump_form;
  logic              pending_same;

  assign jump_start   = write_1_q.valid && (write_1_q.creg == CREG_JUMP_N);
  assign pending_same = write_2_q.valid && (write_2_q.ctx == write_1_q.ctx);

  always_comb begin
    jump_poly_a = ctx_cfg[write_1_q.ctx].poly_a;
    jump_poly_b = ctx_cfg[write_1_q.ctx].poly_b;
    jump_form   = ctx_cfg[write_1_q.ctx].cfg;
    if (pending_same && (write_2_q.creg == CREG_POLY_A)) jump_poly_a = write_2_q.data[LFSR_W-1:0];
    if (pending_same && (write_2_q.creg == CREG_POLY_B)) jump_poly_b = write_2_q.data[LFSR_W-1:0];
    if (pending_same && (write_2_q.creg == CREG_CFG)) jump_form = write_2_q.data[CFG_W-1:0];
  end

  mbp_cgen_jump u_jump (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (jump_start),
      .ctx_i     (write_1_q.ctx),
      .chips_i   (write_1_q.data[OVSF_W-1:0]),
      .poly_a_i  (jump_poly_a),
      .poly_b_i  (jump_poly_b),
      .fib_a_i   (jump_form[CFG_FIB_A]),
      .fib_b_i   (jump_form[CFG_FIB_B]),
      .jump_a_i  (jump_a_q[write_1_q.ctx]),
      .jump_b_i  (jump_b_q[write_1_q.ctx]),
      .land_o    (land),
      .land_ctx_o(land_ctx),
      .next_a_i  (next_a[land_ctx]),
      .next_b_i  (next_b[land_ctx]),
      .state_a_o (land_a),
      .state_b_o (land_b),
      .chips_o   (land_chips)
  );

  // ==========================================================================
  // Reads
  // ==========================================================================

  // State and chip counter read as a step of this cycle starts from them,
  // other registers as written from the next cycle on
  ctx_cfg_t            read_cfg;
  logic     [XLEN-1:0] rdata_d;
  logic     [XLEN-1:0] rdata_q;

  assign read_cfg = written(written(ctx_cfg[bus_ctx], write_2_q, bus_ctx), write_1_q, bus_ctx);

  always_comb begin
    rdata_d = '0;
    unique case (bus_reg)
      CREG_POLY_A:  rdata_d = XLEN'(read_cfg.poly_a);
      CREG_POLY_B:  rdata_d = XLEN'(read_cfg.poly_b);
      CREG_STATE_A: rdata_d = XLEN'(state_a[bus_ctx]);
      CREG_STATE_B: rdata_d = XLEN'(state_b[bus_ctx]);
      CREG_MASK_AI: rdata_d = XLEN'(read_cfg.mask_ai);
      CREG_MASK_BI: rdata_d = XLEN'(read_cfg.mask_bi);
      CREG_MASK_AQ: rdata_d = XLEN'(read_cfg.mask_aq);
      CREG_MASK_BQ: rdata_d = XLEN'(read_cfg.mask_bq);
      CREG_OVSF: begin
        rdata_d[OVSF_CODE_LSB+:OVSF_W]     = read_cfg.code;
        rdata_d[OVSF_LOG_SF_LSB+:LOG_SF_W] = read_cfg.log_sf;
        rdata_d[OVSF_COUNT_LSB+:OVSF_W]    = counter[bus_ctx];
      end
      CREG_JUMP_A:  rdata_d = XLEN'(jump_a_q[bus_ctx]);
      CREG_JUMP_B:  rdata_d = XLEN'(jump_b_q[bus_ctx]);
      CREG_CFG:     rdata_d = XLEN'(read_cfg.cfg);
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
