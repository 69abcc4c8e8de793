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
    input logic                write_i,
    input creg_e               write_reg_i,
    input logic  [WRITE_W-1:0] write_data_i,

    // Jump landing in this cycle, from the advanced state
    input logic  jump_i,
    input lfsr_t jump_state_a_i,
    input lfsr_t jump_state_b_i,
    input ovsf_t jump_count_i,

    output code_t    [CHIPS_PER_STEP-1:0] chip_o,
    output ctx_cfg_t                      cfg_o,
    output lfsr_t                         state_a_o,
    output lfsr_t                         state_b_o,
    output ovsf_t                         counter_o,
    output lfsr_t                         next_a_o,
    output lfsr_t                         next_b_o
);

  localparam int unsigned AHEAD = CHIPS_PER_STEP + 1;

  // ==========================================================================
  // Settings in effect
  // ==========================================================================
  ctx_cfg_t cfg_q;
  lfsr_t    state_a_q;
  lfsr_t    state_b_q;
  ovsf_t    counter_q;

  lfsr_t    low_a;
  lfsr_t    low_b;
  lfsr_t    q_a;
  lfsr_t    q_b;
  logic     hold_a;
  logic     hold_b;

  assign low_a  = low_mask(cfg_q.poly_a);
  assign low_b  = low_mask(cfg_q.poly_b);
  assign q_a    = low_part(cfg_q.poly_a, low_a);
  assign q_b    = low_part(cfg_q.poly_b, low_b);
  assign hold_a = (cfg_q.poly_a == '0);
  assign hold_b = (cfg_q.poly_b == '0);

  // ==========================================================================
  // States ahead of the current phase
  // ==========================================================================
  lfsr_t [AHEAD-1:0] ahead_a;
  lfsr_t [AHEAD-1:0] ahead_b;

  assign ahead_a[0] = state_a_q;
  assign ahead_b[0] = state_b_q;

  for (genvar k = 1; k < AHEAD; k++) begin : g_ahead
    assign ahead_a[k] = hold_a ? state_a_q : lfsr_step(
        ahead_a[k-1], low_a, q_a, cfg_q.cfg[CFG_FIB_A]
    );
    assign ahead_b[k] = hold_b ? state_b_q : lfsr_step(
        ahead_b[k-1], low_b, q_b, cfg_q.cfg[CFG_FIB_B]
    );
  end

  // ==========================================================================
  // Chips
  // ==========================================================================

  // Only state bits below the degree take part, also in the chips
  lfsr_t mask_ai;
  lfsr_t mask_bi;
  lfsr_t mask_aq;
  lfsr_t mask_bq;
  ovsf_t code_rev;

  assign mask_ai = cfg_q.mask_ai & low_a;
  assign mask_bi = cfg_q.mask_bi & low_b;
  assign mask_aq = cfg_q.mask_aq & low_a;
  assign mask_bq = cfg_q.mask_bq & low_b;

  // parity(c AND rev(t)) equals parity(rev(c) AND t) over the log2 SF low bits
  always_comb begin
    code_rev = '0;
    for (int log_sf = 0; log_sf < 2 ** LOG_SF_W; log_sf++) begin
      if (cfg_q.log_sf == LOG_SF_W'(log_sf)) begin
        for (int j = 0; j < OVSF_W; j++) begin
          if ((log_sf - 1 - j >= 0) && (log_sf - 1 - j < OVSF_W))
            code_rev[j] = cfg_q.code[log_sf-1-j];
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
      neg_i = cfg_q.cfg[CFG_GOLD] && ((^(ahead_a[k] & mask_ai)) ^ (^(ahead_b[k] & mask_bi)));
      neg_q = cfg_q.cfg[CFG_GOLD] && ((^(ahead_a[k] & mask_aq)) ^ (^(ahead_b[k] & mask_bq)));
      neg_ovsf = cfg_q.cfg[CFG_OVSF] && (^(code_rev & phase));

      // (+1,+1) is rotation 0, (-1,+1) 1, (-1,-1) 2 and (+1,-1) 3
      chip_o[k].zero = cfg_q.cfg[CFG_ZERO];
      chip_o[k].rot[1] = neg_q ^ neg_ovsf;
      chip_o[k].rot[0] = neg_i ^ neg_q;
    end
  end

  // ==========================================================================
  // Next phase
  // ==========================================================================
  ovsf_t step_chips;

  always_comb begin
    next_a_o   = state_a_q;
    next_b_o   = state_b_q;
    step_chips = '0;
    if (advance_i) begin
      step_chips = OVSF_W'(count_i);
      for (int unsigned k = 1; k < AHEAD; k++) begin
        if (count_i == STEP_COUNT_W'(k)) begin
          next_a_o = ahead_a[k];
          next_b_o = ahead_b[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q     <= '0;
      state_a_q <= '0;
      state_b_q <= '0;
      counter_q <= '0;
    end else begin
      state_a_q <= jump_i ? jump_state_a_i : next_a_o;
      state_b_q <= jump_i ? jump_state_b_i : next_b_o;
      counter_q <= counter_q + step_chips + (jump_i ? jump_count_i : '0);
      if (write_i) begin
        unique case (write_reg_i)
          CREG_POLY_A:  cfg_q.poly_a <= write_data_i[LFSR_W-1:0];
          CREG_POLY_B:  cfg_q.poly_b <= write_data_i[LFSR_W-1:0];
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

  assign cfg_o     = cfg_q;
  assign state_a_o = state_a_q;
  assign state_b_o = state_b_q;
  assign counter_o = counter_q;

endmodule
