// ============================================================================
// mbp_vseq_decode.sv  Head decode and rate rule of a sequencer
// ============================================================================

module mbp_vseq_decode
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
#(
    parameter bit          IS_MAC    = 1'b0,
    parameter int unsigned STORE_LAT = ALU_STORE_LAT,
    parameter int unsigned DUMP_LAT  = ALU_DUMP_LAT
) (
    input  vcfg_t   cfg_i,
    input  vinstr_t stay_head_i,
    input  vinstr_t next_head_i,
    output vinfo_t  stay_info_o,
    output vinfo_t  next_info_o
);

  localparam logic [COUNT_W-1:0] NO_STORE = '1;
  localparam int unsigned REACH_W = 4;
  localparam int unsigned REACH_N = 1 << REACH_W;

  // Cycles from the dump latency up to the last first-store value below NO_STORE
  localparam int unsigned DUMP_ROOM = (1 << COUNT_W) - 2 - DUMP_LAT;

  // Configuration facts that do not depend on the operation
  typedef struct packed {
    logic [1:0]          log_a;
    logic [1:0]          log_b;
    logic [1:0]          log_c;
    logic                bad_a;
    logic                bad_b;
    logic                bad_s;
    logic                paired_a;
    logic                paired_b;
    logic                paired_s;
    logic                same_jump;
    logic                same_ab;
    logic                same_as;
    logic                same_bs;
    logic                period_big;
    logic                bcast_bad;
    logic                amp_zero;
    logic                plain_s;
    logic                unit_s;
    logic [REACH_N-1:0]  reach;
    logic [PERIOD_W-1:0] period;
  } cfg_info_t;

  // ==========================================================================
  // Decode and rate rule
  // ==========================================================================

  // The decode reads some fields of whole words and records
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cfg_info_t cfg_decode(input vcfg_t cfg);
    cfg_info_t    info;
    stream_desc_t desc_a;
    stream_desc_t desc_b;
    stream_desc_t desc_s;
    logic [BANK_W-1:0] bank_a;
    logic [BANK_W-1:0] bank_b;
    logic [BANK_W-1:0] bank_s;

    desc_a          = make_desc(cfg.desc_a0, cfg.desc_a1);
    desc_b          = make_desc(cfg.desc_b0, cfg.desc_b1);
    desc_s          = make_desc(cfg.desc_s0, cfg.desc_s1);
    bank_a          = cfg.desc_a0[DESC0_BANK_LSB+:BANK_W];
    bank_b          = cfg.desc_b0[DESC0_BANK_LSB+:BANK_W];
    bank_s          = cfg.desc_s0[DESC0_BANK_LSB+:BANK_W];

    info.log_a      = stream_log_rate(desc_a);
    info.log_b      = stream_log_rate(desc_b);
    info.log_c      = stream_log_rate(desc_s);
    info.bad_a      = desc_bad(desc_a);
    info.bad_b      = desc_bad(desc_b);
    info.bad_s      = desc_bad(desc_s);
    info.paired_a   = (desc_a.mode == AMODE_PAIRED);
    info.paired_b   = (desc_b.mode == AMODE_PAIRED);
    info.paired_s   = (desc_s.mode == AMODE_PAIRED);
    info.same_jump  = (desc_a.span == desc_b.span);
    info.same_ab    = (bank_a == bank_b);
    info.same_as    = (bank_a == bank_s);
    info.same_bs    = (bank_b == bank_s);
    info.period     = cfg.post[POST_PERIOD_LSB+:PERIOD_W];
    info.period_big = (info.period > PERIOD_W'(BANK_SAMPLES));
    info.bcast_bad  = (info.period[2:0] != 3'd0) || (info.period < PERIOD_W'(64));
    info.amp_zero   = (cfg.demap_scale[DEMAP_AMP_W-1:0] == '0);
    info.plain_s    = (desc_s.mode == AMODE_LINEAR) || (desc_s.mode == AMODE_CIRC);
    info.unit_s     = (desc_s.stride == STRIDE_W'(1));

    // Period at least 2^p
    for (int unsigned p = 0; p < REACH_N; p++) begin
      info.reach[p] = ((info.period >> p) != '0);
    end
    return info;
  endfunction

  // Whether the last step of an operation comes at most budget cycles after
  // its first one
  function automatic logic steps_within(input logic [VLEN_W-1:0] len, input logic [1:0] log_e,
                                        input logic [2:0] log_k, input int unsigned budget);
    int unsigned steps;
    case (log_k)
      3'd0:    steps = budget + 1;
      3'd1:    steps = (budget >> 1) + 1;
      default: steps = 1;
    endcase
    return len <= (VLEN_W'(steps) << log_e);
  endfunction

  function automatic vinfo_t decode(input vinstr_t instr, input cfg_info_t cfg);
    vinfo_t                     info;
    logic                       two;
    logic                       bfly;
    logic                       bfly_bad;
    logic                       bfly4;
    logic                       bfly4_bad;
    logic                       demap;
    logic                       demap_bad;
    logic                       paired_bad;
    logic                       one_step;
    logic                       two_steps;
    logic                       later;
    logic        [         2:0] rate_min;
    logic        [         2:0] rate;
    logic        [         2:0] log_r;
    logic                       paced;
    logic                       found;
    logic                       allowed;
    logic                       dump_fits;
    logic        [ COUNT_W-1:0] dump_first;
    logic        [PERIOD_W-1:0] dump_steps;
    logic        [ REACH_W-1:0] need;
    logic        [ REACH_W-1:0] have;
    int unsigned                cand_log_e;
    int unsigned                cand_log_k;

    info        = '0;
    info.is_cfg = (instr.vclass == VCLASS_CFG);

    // Streams of the operation
    if (IS_MAC) begin
      bfly = (instr.func == 7'(MAC_BFLY));
      bfly4 = (instr.func == 7'(MAC_BFLY4));
      demap = (instr.func == 7'(MAC_DEMAP));
      info.use_b = (instr.func == 7'(MAC_CMAC)) || (instr.func == 7'(MAC_CMUL)) || bfly || bfly4 ||
                   (demap && !instr.operand[VOPND_DEMAP_WCONST]);
      info.dumps = ((instr.func == 7'(MAC_CMAC)) || (instr.func == 7'(MAC_MAG2))) &&
                   (cfg.period != '0);
      info.elem = (instr.func == 7'(MAC_CMUL)) || bfly || bfly4 || (instr.func == 7'(MAC_COPY)) ||
                  demap;
      log_r = 3'd0;
      two = 1'b0;
    end else begin
      bfly       = 1'b0;
      bfly4      = 1'b0;
      demap      = 1'b0;
      two        = (instr.func == 7'(ALU_CORR)) && (instr.mods[VMOD_LOAD_LSB+:2] == LOAD_TWO);
      info.bcast = (instr.func == 7'(ALU_CORR)) && (instr.mods[VMOD_LOAD_LSB+:2] == LOAD_BCAST);
      info.elem  = (instr.func != 7'(ALU_CORR));
      info.use_b = two || (instr.mods[VMOD_LOAD_LSB+:2] == LOAD_OPND);
      info.dumps = (instr.func == 7'(ALU_CORR)) && (cfg.period != '0);
      log_r      = two ? 3'd4 : 3'd3;
    end
    info.use_s = info.elem || info.dumps;
    info.log_c = cfg.log_c;

    // Slowest stream, as an index into 4, 2, 1, 1/2, ..., 1/16
    rate_min   = 3'd2 - {1'b0, cfg.log_a};
    if (info.use_b && (3'd2 - {1'b0, cfg.log_b} > rate_min)) begin
      rate_min = 3'd2 - {1'b0, cfg.log_b};
    end
    if (info.elem && !demap && (3'd2 - {1'b0, cfg.log_c} > rate_min)) begin
      rate_min = 3'd2 - {1'b0, cfg.log_c};
    end
    if (info.bcast) rate_min = 3'd2;

    // The demapper packs its S words itself, and a step of 64QAM symbols
    // holds at most two of them
    if (demap && (instr.operand[VOPND_DEMAP_CONST_LSB+:2] == DEMAP_QAM64) && (rate_min == '0)) begin
      rate_min = 3'd1;
    end

    // Dump pacing, e x R <= c x k x P with e dividing P. The budget test
    // P x c x k >= e x R becomes P >= 2^(need - have), so no shifter is needed.
    // The slowest rate is taken when no faster one fits.
    paced      = info.dumps && !info.bcast;
    found      = 1'b0;
    rate       = 3'd6;
    dump_fits  = 1'b0;
    dump_first = NO_STORE;
    for (int unsigned cand = 0; cand <= 6; cand++) begin
      cand_log_e = (cand <= 2) ? 2 - cand : 0;
      cand_log_k = (cand <= 2) ? 0 : cand - 2;
      need = REACH_W'(cand_log_e) + REACH_W'(log_r);
      have = REACH_W'(cfg.log_c) + REACH_W'(cand_log_k);
      allowed    = (3'(cand) >= rate_min) &&
                   (!paced || ((cfg.reach[(need > have) ? need - have : '0]) &&
                               ((cfg.period & ((PERIOD_W'(1) << cand_log_e) - 1'b1)) == '0)));
      if (!found && (allowed || (cand == 6))) begin
        found = 1'b1;
        rate = 3'(cand);
        dump_steps = cfg.period >> cand_log_e;
        dump_fits = (dump_steps != '0) && (dump_steps <= PERIOD_W'((DUMP_ROOM >> cand_log_k) + 1));
        dump_first = COUNT_W'(DUMP_LAT) + (COUNT_W'(dump_steps - 1'b1) << cand_log_k);
      end
    end
    info.log_e = (rate <= 3'd2) ? 2'(3'd2 - rate) : 2'd0;
    info.log_k = (rate <= 3'd2) ? 3'd0 : rate - 3'd2;
    info.dump_len = IS_MAC ? COUNT_W'(1) : COUNT_W'(1) << (log_r - {1'b0, info.log_c});

    // Butterflies run at two per cycle whatever the streams allow
    bfly_bad = bfly && ((cfg.log_a == 2'd0) || (cfg.log_b == 2'd0) || (cfg.log_c != 2'd2) ||
                        (instr.operand[VOPND_STAGE_W-1:0] > VOPND_STAGE_W'(BFLY_STAGE_MAX)));
    if (bfly) begin
      info.log_e = 2'd1;
      info.log_k = 3'd0;
    end

    // A radix-4 butterfly takes one step of two elements per butterfly from
    // paired A and B streams with one jump, and L counts its steps. Paired
    // streams serve no other operation.
    bfly4_bad = bfly4 && (!cfg.paired_a || !cfg.paired_b || !cfg.same_jump || cfg.paired_s ||
                          (cfg.log_c != 2'd2) || instr.len[0] ||
                          (instr.operand[VOPND_STAGE_W-1:0] > VOPND_STAGE_W'(BFLY4_STAGE_MAX)));
    paired_bad = !bfly4 && (cfg.paired_a || (info.use_b && cfg.paired_b) ||
                            (info.use_s && cfg.paired_s));
    info.bfly4 = bfly4;
    info.demap = demap;
    if (bfly4) begin
      info.log_e = 2'd0;
      info.log_k = 3'd0;
    end

    // First store cycle after the start, saturated
    if (bfly4) begin
      info.first_store = COUNT_W'(MAC_BFLY4_STORE_LAT);
    end else if (demap) begin
      info.first_store = COUNT_W'(MAC_DEMAP_STORE_LAT);
    end else if (info.elem) begin
      info.first_store = COUNT_W'(STORE_LAT);
    end else if (paced && (instr.len >= cfg.period) && dump_fits) begin
      info.first_store = dump_first;
    end else begin
      info.first_store = NO_STORE;
    end

    // Configuration errors. A demapper that takes a constant weight reads
    // no B, so its B descriptor is left unchecked.
    demap_bad = demap && (cfg.amp_zero || !cfg.plain_s || !cfg.unit_s);
    info.cfg_err = cfg.bad_a || (info.use_b && cfg.bad_b) || (info.use_s && cfg.bad_s) ||
        (info.use_b && cfg.same_ab) || (info.use_s && cfg.same_as) ||
        (info.use_b && info.use_s && cfg.same_bs) || cfg.period_big ||
        (info.bcast && cfg.bcast_bad) || bfly_bad || bfly4_bad || demap_bad || paired_bad;

    // Retire of an operation that retires with its last accumulator update,
    // as the update latency plus d cycles after its start. Bit k marks d <= k. Any other
    // operation retires after the stores of every earlier one, through the
    // S port rule.
    one_step = (instr.len <= (VLEN_W'(1) << info.log_e));
    two_steps = (info.log_k == '0) && (instr.len <= (VLEN_W'(2) << info.log_e));
    later = IS_MAC && (instr.func == 7'(MAC_SEARCH));
    info.retire_early = '0;
    if (!info.elem && (info.first_store == NO_STORE)) begin
      info.retire_early[0] = one_step && !later;
      info.retire_early[1] = one_step || (two_steps && !later);
    end

    // The higher bits serve the wait behind a DEMAP, whose retire comes up to
    // 11 cycles after the next start
    if (IS_MAC && !info.elem && (info.first_store == NO_STORE)) begin
      for (int unsigned k = 2; k < EARLY_W; k++) begin
        info.retire_early[k] = steps_within(instr.len, info.log_e, info.log_k, later ? k - 1 : k);
      end
    end
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  cfg_info_t cfg_info;

  // The configuration facts are shared by both heads
  assign cfg_info    = cfg_decode(cfg_i);
  assign stay_info_o = decode(stay_head_i, cfg_info);
  assign next_info_o = decode(next_head_i, cfg_info);

endmodule
