// ============================================================================
// mbp_cgen_ctx.sv  One code context with its LFSRs and OVSF counter
// ============================================================================

module mbp_cgen_ctx
  import mbp_pkg::*;
  import mbp_cgen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Consumption of the step presented in this cycle
    input logic                    advance_i,
    input logic [STEP_COUNT_W-1:0] count_i,

    // Register write in its apply cycle
    input logic                  write_i,
    input creg_e                 write_reg_i,
    input logic    [WRITE_W-1:0] write_data_i,
    input lfsr_t                 write_low_i,
    input shift_t                write_shift_i,
    input series_t               write_series_i,

    // Jump landing in this cycle, the step's advance included
    input logic  jump_i,
    input lfsr_t jump_state_a_i,
    input lfsr_t jump_state_b_i,
    input ovsf_t jump_chips_i,

    output code_t    [CHIPS_PER_STEP-1:0] chip_o,
    output ctx_cfg_t                      cfg_o,
    output lfsr_t                         low_a_o,
    output lfsr_t                         low_b_o,
    output shift_t                        shift_a_o,
    output shift_t                        shift_b_o,
    output series_t                       series_a_o,
    output series_t                       series_b_o,
    output lfsr_t                         state_a_o,
    output lfsr_t                         state_b_o,
    output ovsf_t                         counter_o
);

  // ==========================================================================
  // Settings in effect
  // ==========================================================================

  // The degree masks are decoded before the write lands, to keep the
  // priority encode off the chip and advance paths
  ctx_cfg_t cfg_q;
  lfsr_t    low_a_q;
  lfsr_t    low_b_q;
  shift_t   shift_a_q;
  shift_t   shift_b_q;
  series_t  series_a_q;
  series_t  series_b_q;
  lfsr_t    state_a_q;
  lfsr_t    state_b_q;
  ovsf_t    counter_q;

  logic     hold_a;
  logic     hold_b;

  assign hold_a = !low_a_q[0];
  assign hold_b = !low_b_q[0];

  // ==========================================================================
  // Carries of the next four steps
  // ==========================================================================
  carries_t carry_a;
  carries_t carry_b;

  assign carry_a = lfsr_carries(state_a_q, cfg_q.poly_a, low_a_q, cfg_q.cfg[CFG_FIB_A]);
  assign carry_b = lfsr_carries(state_b_q, cfg_q.poly_b, low_b_q, cfg_q.cfg[CFG_FIB_B]);

  // ==========================================================================
  // Chips
  // ==========================================================================

  // Only state bits below the degree take part, also in the chips
  chip_parity_t parity_ai;
  chip_parity_t parity_bi;
  chip_parity_t parity_aq;
  chip_parity_t parity_bq;
  ovsf_t        code_rev;

  assign parity_ai = masked_parity(
      state_a_q, cfg_q.poly_a, low_a_q, cfg_q.cfg[CFG_FIB_A], carry_a, cfg_q.mask_ai & low_a_q
  );
  assign parity_bi = masked_parity(
      state_b_q, cfg_q.poly_b, low_b_q, cfg_q.cfg[CFG_FIB_B], carry_b, cfg_q.mask_bi & low_b_q
  );
  assign parity_aq = masked_parity(
      state_a_q, cfg_q.poly_a, low_a_q, cfg_q.cfg[CFG_FIB_A], carry_a, cfg_q.mask_aq & low_a_q
  );
  assign parity_bq = masked_parity(
      state_b_q, cfg_q.poly_b, low_b_q, cfg_q.cfg[CFG_FIB_B], carry_b, cfg_q.mask_bq & low_b_q
  );

  // parity(c AND rev(t)) equals parity(rev(c) AND t) over the log2 SF low bits
  always_comb begin
    code_rev = '0;
    for (int log_sf = 0; log_sf < 2 ** LOG_SF_W; log_sf++) begin
      if (cfg_q.log_sf == LOG_SF_W'(log_sf)) begin
        for (int j = 0; j < OVSF_W; j++) begin
          if ((log_sf - 1 - j >= 0) && (log_sf - 1 - j < OVSF_W)) begin
            code_rev[j] = cfg_q.code[log_sf-1-j];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < CHIPS_PER_STEP; k++) begin
      logic  neg_i;
      logic  neg_q;
      logic  neg_ovsf;
      ovsf_t phase;
      phase = counter_q + OVSF_W'(k);
      neg_i = cfg_q.cfg[CFG_GOLD] && (parity_ai[k] ^ parity_bi[k]);
      neg_q = cfg_q.cfg[CFG_GOLD] && (parity_aq[k] ^ parity_bq[k]);
      neg_ovsf = cfg_q.cfg[CFG_OVSF] && parity(PARITY_W'(OVSF_W'(code_rev & phase)));

      // (+1,+1) is rotation 0, (-1,+1) 1, (-1,-1) 2 and (+1,-1) 3
      chip_o[k].zero = cfg_q.cfg[CFG_ZERO];
      chip_o[k].rot[1] = neg_q ^ neg_ovsf;
      chip_o[k].rot[0] = neg_i ^ neg_q;
    end
  end

  // ==========================================================================
  // Next phase
  // ==========================================================================
  lfsr_t next_a;
  lfsr_t next_b;
  logic  stepping;
  ovsf_t step_chips;

  assign stepping   = advance_i && (count_i != '0) && (32'(count_i) <= CHIPS_PER_STEP);
  assign step_chips = stepping ? OVSF_W'(count_i) : '0;

  always_comb begin
    next_a = state_a_q;
    next_b = state_b_q;
    if (stepping && !hold_a) begin
      next_a = lfsr_next(state_a_q, cfg_q.poly_a, low_a_q, cfg_q.cfg[CFG_FIB_A], carry_a, count_i);
    end
    if (stepping && !hold_b) begin
      next_b = lfsr_next(state_b_q, cfg_q.poly_b, low_b_q, cfg_q.cfg[CFG_FIB_B], carry_b, count_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q      <= '0;
      low_a_q    <= '0;
      low_b_q    <= '0;
      shift_a_q  <= shift_t'(LFSR_W);
      shift_b_q  <= shift_t'(LFSR_W);
      series_a_q <= series_t'(1);
      series_b_q <= series_t'(1);
      state_a_q  <= '0;
      state_b_q  <= '0;
      counter_q  <= '0;
    end else begin
      state_a_q <= jump_i ? jump_state_a_i : next_a;
      state_b_q <= jump_i ? jump_state_b_i : next_b;
      counter_q <= counter_q + step_chips + (jump_i ? jump_chips_i : '0);
      if (write_i) begin
        unique case (write_reg_i)
          CREG_POLY_A: begin
            cfg_q.poly_a <= write_data_i[LFSR_W-1:0];
            low_a_q      <= write_low_i;
            shift_a_q    <= write_shift_i;
            series_a_q   <= write_series_i;
          end
          CREG_POLY_B: begin
            cfg_q.poly_b <= write_data_i[LFSR_W-1:0];
            low_b_q      <= write_low_i;
            shift_b_q    <= write_shift_i;
            series_b_q   <= write_series_i;
          end
          CREG_STATE_A: state_a_q <= write_data_i[LFSR_W-1:0];
          CREG_STATE_B: state_b_q <= write_data_i[LFSR_W-1:0];
          CREG_MASK_AI: cfg_q.mask_ai <= write_data_i[LFSR_W-1:0];
          CREG_MASK_BI: cfg_q.mask_bi <= write_data_i[LFSR_W-1:0];
          CREG_MASK_AQ: cfg_q.mask_aq <= write_data_i[LFSR_W-1:0];
          CREG_MASK_BQ: cfg_q.mask_bq <= write_data_i[LFSR_W-1:0];
          CREG_OVSF: begin
            cfg_q.code   <= write_data_i[OVSF_CODE_LSB+:OVSF_W];
            cfg_q.log_sf <= write_data_i[OVSF_LOG_SF_LSB+:LOG_SF_W];
            counter_q    <= write_data_i[OVSF_COUNT_LSB+:OVSF_W];
          end
          CREG_CFG: cfg_q.cfg <= write_data_i[CFG_W-1:0];
          default: ;
        endcase
      end
    end
  end

  assign cfg_o      = cfg_q;
  assign low_a_o    = low_a_q;
  assign low_b_o    = low_b_q;
  assign shift_a_o  = shift_a_q;
  assign shift_b_o  = shift_b_q;
  assign series_a_o = series_a_q;
  assign series_b_o = series_b_q;
  assign state_a_o  = state_a_q;
  assign state_b_o  = state_b_q;
  assign counter_o  = counter_q;

endmodule
