// ============================================================================
// mbp_vseq.sv  Cluster sequencer with queue, start rule and retire
// ============================================================================

module mbp_vseq
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
#(
    parameter bit          IS_MAC     = 1'b0,
    parameter int unsigned STORE_LAT  = ALU_STORE_LAT,
    parameter int unsigned UPDATE_LAT = ALU_UPDATE_LAT,
    parameter int unsigned DUMP_LAT   = ALU_DUMP_LAT,
    parameter int unsigned NUM_ACCS   = ALU_ACCS
) (
    input logic clk_i,
    input logic rst_ni,

    mbp_vq_if.seq       vq,
    mbp_regbus_if.slave regs,

    // Datapath control
    output vstep_t                step_o,
    output logic                  flush_o,
    output logic                  halt_o,
    input  logic                  refused_i,
    input  logic   [ ITCM_AW-1:0] refused_pc_i,
    input  logic                  reads_left_i,
    input  logic   [NUM_ACCS-1:0] acc_ovf_i,
    output logic   [NUM_ACCS-1:0] acc_ovf_clear_o,

    output logic irq_fault_o
);

  localparam int unsigned QPTR_W = $clog2(VQ_DEPTH);
  localparam int unsigned QCNT_W = QPTR_W + 1;
  localparam logic [COUNT_W-1:0] NO_STORE = '1;
  localparam int unsigned REACH_W = 4;
  localparam int unsigned REACH_N = 1 << REACH_W;

  // Cycles from the dump latency up to the last first-store value below NO_STORE
  localparam int unsigned DUMP_ROOM = (1 << COUNT_W) - 2 - DUMP_LAT;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct packed {
    logic [XLEN-1:0]  desc_a0;
    logic [XLEN-1:0]  desc_a1;
    logic [XLEN-1:0]  desc_b0;
    logic [XLEN-1:0]  desc_b1;
    logic [XLEN-1:0]  desc_s0;
    logic [XLEN-1:0]  desc_s1;
    logic [XLEN-1:0]  post;
    logic [XLEN-1:0]  code;
    logic [CTX_W-1:0] ctx_base;
  } cfg_t;

  // Operation decoded one cycle ahead of its start
  typedef struct packed {
    logic               is_cfg;
    logic               bcast;
    logic               elem;
    logic               use_b;
    logic               use_s;
    logic               dumps;
    logic               cfg_err;
    logic [1:0]         log_e;
    logic [2:0]         log_k;
    logic [1:0]         log_c;
    logic [COUNT_W-1:0] first_store;
    logic [COUNT_W-1:0] dump_len;
  } info_t;

  // Configuration facts that do not depend on the operation
  typedef struct packed {
    logic [1:0]          log_a;
    logic [1:0]          log_b;
    logic [1:0]          log_c;
    logic                bad_a;
    logic                bad_b;
    logic                bad_s;
    logic                same_ab;
    logic                same_as;
    logic                same_bs;
    logic                period_big;
    logic                bcast_bad;
    logic [REACH_N-1:0]  reach;
    logic [PERIOD_W-1:0] period;
  } cfg_info_t;

  typedef struct packed {
    logic               valid;
    logic [ITCM_AW-1:0] pc;
  } retire_t;

  // Step of a starting or of a running operation
  typedef struct packed {
    logic                last;
    logic [2:0]          count;
    logic [PERIOD_W-1:0] phase_sum;
    logic                dump;
  } plan_t;

  // ==========================================================================
  // Decode and rate rule
  // ==========================================================================

  // The decode reads some fields of whole words and records
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cfg_info_t cfg_decode(input cfg_t cfg);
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
    info.same_ab    = (bank_a == bank_b);
    info.same_as    = (bank_a == bank_s);
    info.same_bs    = (bank_b == bank_s);
    info.period     = cfg.post[POST_PERIOD_LSB+:PERIOD_W];
    info.period_big = (info.period > PERIOD_W'(BANK_SAMPLES));
    info.bcast_bad  = (info.period[2:0] != 3'd0) || (info.period < PERIOD_W'(64));

    // Period at least 2^p
    for (int unsigned p = 0; p < REACH_N; p++) begin
      info.reach[p] = ((info.period >> p) != '0);
    end
    return info;
  endfunction

  function automatic info_t decode(input vinstr_t instr, input cfg_info_t cfg);
    info_t                      info;
    logic                       two;
    logic                       bfly;
    logic                       bfly_bad;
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
      info.use_b = (instr.func == 7'(MAC_CMAC)) || (instr.func == 7'(MAC_CMUL)) || bfly;
      info.dumps = ((instr.func == 7'(MAC_CMAC)) || (instr.func == 7'(MAC_MAG2))) &&
                   (cfg.period != '0);
      info.elem = (instr.func == 7'(MAC_CMUL)) || bfly || (instr.func == 7'(MAC_COPY));
      log_r = 3'd0;
      two = 1'b0;
    end else begin
      bfly       = 1'b0;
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
    if (info.elem && (3'd2 - {1'b0, cfg.log_c} > rate_min)) begin
      rate_min = 3'd2 - {1'b0, cfg.log_c};
    end
    if (info.bcast) rate_min = 3'd2;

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

    // First store cycle after the start, saturated
    if (info.elem) begin
      info.first_store = COUNT_W'(STORE_LAT);
    end else if (paced && (instr.len >= cfg.period) && dump_fits) begin
      info.first_store = dump_first;
    end else begin
      info.first_store = NO_STORE;
    end

    // Configuration errors
    info.cfg_err = cfg.bad_a || (info.use_b && cfg.bad_b) || (info.use_s && cfg.bad_s) ||
        (info.use_b && cfg.same_ab) || (info.use_s && cfg.same_as) ||
        (info.use_b && info.use_s && cfg.same_bs) || cfg.period_big ||
        (info.bcast && cfg.bcast_bad) || bfly_bad;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Size of one step, its place in the dump period and whether it dumps
  function automatic plan_t plan_step(input logic [VLEN_W-1:0] remaining, input logic [1:0] log_e,
                                      input logic [PERIOD_W-1:0] phase,
                                      input logic [PERIOD_W-1:0] period, input logic paced,
                                      input logic bcast, input logic [1:0] laps);
    plan_t       plan;
    logic  [2:0] size;
    logic        bcast_dump;
    size           = 3'd1 << log_e;
    plan.last      = (remaining <= VLEN_W'(size));
    plan.count     = plan.last ? remaining[2:0] : size;
    plan.phase_sum = phase + PERIOD_W'(plan.count);
    bcast_dump     = bcast && (laps == 2'd2) && (phase < PERIOD_W'(64)) && (phase[2:0] == 3'd0);
    plan.dump      = (paced && (plan.phase_sum == period)) || bcast_dump;
    return plan;
  endfunction

  // ==========================================================================
  // Queue
  // ==========================================================================
  vinstr_t              queue_q         [VQ_DEPTH];
  logic    [QPTR_W-1:0] rd_q;
  logic    [QPTR_W-1:0] wr_q;
  logic    [QCNT_W-1:0] level_q;
  logic    [QCNT_W-1:0] level_after_pop;
  vinstr_t              head_q;
  vinstr_t              head;
  vinstr_t              stay_head;
  vinstr_t              next_head;
  logic                 head_valid;
  logic                 pop;
  logic                 push_ok;
  logic                 faulted_q;
  logic                 fault_now;

  assign head = head_q;
  assign head_valid = (level_q != '0);
  assign level_after_pop = level_q - QCNT_W'(pop);
  assign push_ok = vq.push && !faulted_q && !fault_now && (level_after_pop != QCNT_W'(VQ_DEPTH));

  // Head of the next cycle without a start and with one. The head entry is
  // also held in a register of its own, so that the start rule and the decode
  // do not wait for a read of the queue.
  assign stay_head = (level_q == '0) ? vq.instr : head_q;
  assign next_head = (level_q == QCNT_W'(1)) ? vq.instr : queue_q[rd_q+QPTR_W'(1)];

  always_ff @(posedge clk_i) begin
    head_q <= pop ? next_head : stay_head;
  end

  // A refused push still writes the entry at the write pointer. That entry
  // holds nothing live (in a full queue it is the head, which is read from
  // head_q), and the start decision is kept out of the entry enables.
  always_ff @(posedge clk_i) begin
    if (vq.push) queue_q[wr_q] <= vq.instr;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fault_now) begin
      rd_q    <= '0;
      wr_q    <= '0;
      level_q <= '0;
    end else begin
      rd_q    <= rd_q + QPTR_W'(pop);
      wr_q    <= wr_q + QPTR_W'(push_ok);
      level_q <= level_after_pop + QCNT_W'(push_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vq.full    <= 1'b0;
      vq.started <= 1'b0;
      vq.dropped <= 1'b0;
    end else begin
      vq.full    <= !fault_now && (level_after_pop + QCNT_W'(push_ok) == QCNT_W'(VQ_DEPTH));
      vq.started <= pop;
      vq.dropped <= vq.push && !push_ok;
    end
  end

  assign vq.faulted = faulted_q;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  cfg_t                      cfg_q;
  cfg_t                      cfg_head;
  cfg_t                      cfg_next;
  cfg_info_t                 cfg_info;
  info_t                     stay_info_q;
  info_t                     next_info_q;
  logic                      popped_q;
  info_t                     head_info;
  logic                      cfg_start;
  logic      [NUM_BANKS-1:0] bank_a_hot_q;
  logic      [NUM_BANKS-1:0] bank_b_hot_q;
  logic      [NUM_BANKS-1:0] bank_s_hot_q;

  assign cfg_start = head_valid && (head.vclass == VCLASS_CFG) && !fault_now;

  // A configuration write at the head is applied here even in a fault
  // cycle, so that the decode below does not wait for the start decision.
  // The queue is emptied after a fault, and that decode is never used.
  always_comb begin
    cfg_head = cfg_q;
    if (head_valid && (head.vclass == VCLASS_CFG)) begin
      case (head.func)
        7'(VCFG_DESC_A0): cfg_head.desc_a0 = head.data;
        7'(VCFG_DESC_A1): cfg_head.desc_a1 = head.data;
        7'(VCFG_DESC_B0): cfg_head.desc_b0 = head.data;
        7'(VCFG_DESC_B1): cfg_head.desc_b1 = head.data;
        7'(VCFG_DESC_S0): cfg_head.desc_s0 = head.data;
        7'(VCFG_DESC_S1): cfg_head.desc_s1 = head.data;
        7'(VCFG_POST):    cfg_head.post = head.data;
        7'(VCFG_CODE):    cfg_head.code = head.data;
        7'(VCFG_CTXBASE): cfg_head.ctx_base = head.data[CTX_W-1:0];
        default:          ;
      endcase
    end
  end

  assign cfg_next = cfg_start ? cfg_head : cfg_q;
  assign cfg_info = cfg_decode(cfg_head);

  // Both possible heads are decoded and registered, and the start of this
  // cycle picks one in the next. A pick ahead of the registers would put the
  // whole decode behind the start decision.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      stay_info_q  <= '0;
      next_info_q  <= '0;
      popped_q     <= 1'b0;
      bank_a_hot_q <= NUM_BANKS'(1);
      bank_b_hot_q <= NUM_BANKS'(1);
      bank_s_hot_q <= NUM_BANKS'(1);
    end else begin
      cfg_q        <= cfg_next;
      stay_info_q  <= decode(stay_head, cfg_info);
      next_info_q  <= decode(next_head, cfg_info);
      popped_q     <= pop;
      bank_a_hot_q <= NUM_BANKS'(1) << cfg_next.desc_a0[DESC0_BANK_LSB+:BANK_W];
      bank_b_hot_q <= NUM_BANKS'(1) << cfg_next.desc_b0[DESC0_BANK_LSB+:BANK_W];
      bank_s_hot_q <= NUM_BANKS'(1) << cfg_next.desc_s0[DESC0_BANK_LSB+:BANK_W];
    end
  end

  assign head_info = popped_q ? next_info_q : stay_info_q;

  // ==========================================================================
  // Start rule
  // ==========================================================================
  logic [  COUNT_W-1:0] bank_count_q    [NUM_BANKS];
  logic [  COUNT_W-1:0] store_count_q;
  logic                 read_busy_q;
  logic                 sched_active_q;
  logic                 op_ready;
  logic                 op_start;
  logic                 cfg_fault;
  logic [   BANK_W-1:0] head_bank_a;
  logic [   BANK_W-1:0] head_bank_b;
  logic [   BANK_W-1:0] head_bank_s;
  logic [NUM_BANKS-1:0] bank_read_free;
  logic [NUM_BANKS-1:0] bank_store_free;

  assign head_bank_a = cfg_q.desc_a0[DESC0_BANK_LSB+:BANK_W];
  assign head_bank_b = cfg_q.desc_b0[DESC0_BANK_LSB+:BANK_W];
  assign head_bank_s = cfg_q.desc_s0[DESC0_BANK_LSB+:BANK_W];

  // Each bank is compared first and the configured banks then pick a result
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_read_free[b]  = (bank_count_q[b] <= COUNT_W'(1));
      bank_store_free[b] = (bank_count_q[b] <= head_info.first_store);
    end
  end

  assign op_ready = head_valid && !head_info.is_cfg && !sched_active_q && !read_busy_q &&
                    ((bank_a_hot_q & bank_read_free) != '0) &&
                    (!head_info.use_b || ((bank_b_hot_q & bank_read_free) != '0)) &&
                    (!head_info.use_s || ((bank_s_hot_q & bank_store_free) != '0)) &&
                    (store_count_q <= head_info.first_store);

  // Nothing starts in a cycle that reports a refused step
  assign op_start = op_ready && !refused_i && !faulted_q;
  assign cfg_fault = op_start && head_info.cfg_err;
  assign pop = op_start || cfg_start;
  assign fault_now = !faulted_q && (refused_i || cfg_fault);
  assign flush_o = fault_now;

  // ==========================================================================
  // Step scheduler
  // ==========================================================================
  vstep_t                op_q;
  vstep_t                op_cur;
  logic   [  VLEN_W-1:0] remaining_q;
  logic   [  VLEN_W-1:0] remaining_cur;
  logic   [         1:0] log_e_q;
  logic   [         1:0] log_e_cur;
  logic   [         2:0] log_k_q;
  logic   [         2:0] log_k_cur;
  logic   [         4:0] wait_q;
  logic   [PERIOD_W-1:0] period_q;
  logic   [PERIOD_W-1:0] period_cur;
  logic   [PERIOD_W-1:0] phase_q;
  logic   [PERIOD_W-1:0] phase_cur;
  logic   [PERIOD_W-1:0] phase_sum;
  logic   [         1:0] laps_q;
  logic   [         1:0] laps_cur;
  logic   [  VLEN_W-1:0] element_q;
  logic   [  VLEN_W-1:0] element_cur;
  logic                  dumped_q;
  logic                  dumped_cur;
  logic   [ COUNT_W-1:0] dump_end_q;
  logic   [ COUNT_W-1:0] dump_end_cur;
  logic   [ COUNT_W-1:0] dump_len_q;
  logic   [ COUNT_W-1:0] dump_len_cur;
  logic                  bcast_q;
  logic                  bcast_cur;
  logic                  paced_q;
  logic                  paced_cur;
  logic                  elem_q;
  logic                  elem_cur;
  logic                  decide;
  plan_t                 start_plan;
  plan_t                 run_plan;
  logic   [PERIOD_W-1:0] start_period;
  logic   [PERIOD_W-1:0] start_phase;
  logic   [         2:0] step_count;
  logic                  step_last;
  logic                  step_dump;

  // Operation attributes as latched at the start
  always_comb begin
    op_cur = op_q;
    if (op_start) begin
      op_cur      = '0;
      op_cur.pc   = head.pc;
      op_cur.op   = head.func;
      op_cur.csrc = code_src_e'(head.mods[VMOD_CSRC_LSB+:2]);
      if (IS_MAC) begin
        op_cur.mode  = head_info.use_b ? LOAD_OPND : LOAD_ONE;
        op_cur.csrc  = CSRC_INSTR;
        op_cur.conj  = head.mods[VMOD_MAC_CONJ];
        op_cur.clear = head.mods[VMOD_MAC_CLR];
      end else begin
        op_cur.mode  = load_mode_e'(head.mods[VMOD_LOAD_LSB+:2]);
        op_cur.conj  = head.operand[VOPND_CONJ];
        op_cur.clear = head.mods[VMOD_CLR];
      end
      op_cur.use_b      = head_info.use_b;
      op_cur.store      = head_info.elem;
      op_cur.log_c      = head_info.log_c;
      op_cur.shift      = cfg_q.post[POST_SHIFT_LSB+:POST_SHIFT_W];
      op_cur.code_instr = cfg_q.code[ALU_ACCS*CODE_W-1:0];
      op_cur.ctx_base   = cfg_q.ctx_base;
      op_cur.operand    = head.operand[VOPND_THR_W-1:0];
      op_cur.bfly_base  = head.operand[BFLY_BASE_LSB+:TWIDDLE_AW];
      op_cur.bank_a     = head_bank_a;
      op_cur.bank_b     = head_bank_b;
      op_cur.bank_s     = head_bank_s;
      op_cur.desc_a     = make_desc(cfg_q.desc_a0, cfg_q.desc_a1);
      op_cur.desc_b     = make_desc(cfg_q.desc_b0, cfg_q.desc_b1);
      op_cur.desc_s     = make_desc(cfg_q.desc_s0, cfg_q.desc_s1);
    end
  end

  assign start_period = cfg_q.post[POST_PERIOD_LSB+:PERIOD_W];

  // A broadcast period counts n - 6 modulo P, from -6
  assign start_phase = head_info.bcast ? start_period - PERIOD_W'(6) : '0;

  assign remaining_cur = op_start ? head.len : remaining_q;
  assign log_e_cur = op_start ? head_info.log_e : log_e_q;
  assign log_k_cur = op_start ? head_info.log_k : log_k_q;
  assign period_cur = op_start ? start_period : period_q;
  assign bcast_cur = op_start ? head_info.bcast : bcast_q;
  assign paced_cur = op_start ? (head_info.dumps && !head_info.bcast) : paced_q;
  assign elem_cur = op_start ? head_info.elem : elem_q;
  assign dump_len_cur = op_start ? head_info.dump_len : dump_len_q;
  assign dumped_cur = op_start ? 1'b0 : dumped_q;
  assign dump_end_cur = op_start ? '0 : dump_end_q;
  assign element_cur = op_start ? '0 : element_q;
  assign laps_cur = op_start ? 2'd0 : laps_q;

  assign phase_cur = op_start ? start_phase : phase_q;

  assign decide     = (op_start && !head_info.cfg_err) ||
                      (sched_active_q && (wait_q == '0) && !fault_now);

  // The start decision arrives late, so the step is planned both ways
  assign start_plan = plan_step(
      head.len,
      head_info.log_e,
      start_phase,
      start_period,
      head_info.dumps && !head_info.bcast,
      head_info.bcast,
      2'd0
  );
  assign run_plan = plan_step(remaining_q, log_e_q, phase_q, period_q, paced_q, bcast_q, laps_q);

  assign step_last = op_start ? start_plan.last : run_plan.last;
  assign step_count = op_start ? start_plan.count : run_plan.count;
  assign phase_sum = op_start ? start_plan.phase_sum : run_plan.phase_sum;
  assign step_dump = op_start ? start_plan.dump : run_plan.dump;

  always_comb begin
    step_o           = op_cur;
    step_o.valid     = decide;
    step_o.count     = step_count;
    step_o.first     = op_start;
    step_o.last      = step_last;
    step_o.clear     = op_start && op_cur.clear;
    step_o.dump      = step_dump;
    step_o.dump_open = step_dump && !dumped_cur;
    step_o.dump_acc  = phase_cur[5:3];
    step_o.index     = element_cur;
    for (int unsigned j = 0; j < ALU_ACCS; j++) begin
      step_o.acc_en[j] = !bcast_cur || (element_cur >= VLEN_W'(7 + 8 * j));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fault_now) begin
      sched_active_q <= 1'b0;
      op_q           <= '0;
      remaining_q    <= '0;
      log_e_q        <= '0;
      log_k_q        <= '0;
      wait_q         <= '0;
      period_q       <= '0;
      phase_q        <= '0;
      laps_q         <= '0;
      element_q      <= '0;
      dumped_q       <= 1'b0;
      dump_end_q     <= '0;
      dump_len_q     <= '0;
      bcast_q        <= 1'b0;
      paced_q        <= 1'b0;
      elem_q         <= 1'b0;
    end else begin
      if (op_start) begin
        op_q       <= op_cur;
        log_e_q    <= log_e_cur;
        log_k_q    <= log_k_cur;
        period_q   <= period_cur;
        bcast_q    <= bcast_cur;
        paced_q    <= paced_cur;
        elem_q     <= elem_cur;
        dump_len_q <= dump_len_cur;
      end

      if (decide) begin
        sched_active_q <= !step_last;
        remaining_q    <= remaining_cur - VLEN_W'(step_count);
        wait_q         <= (5'd1 << log_k_cur) - 5'd1;
        element_q      <= element_cur + VLEN_W'(step_count);
        dumped_q       <= dumped_cur || step_dump;
        if (bcast_cur) begin
          phase_q <= (phase_cur == period_cur - PERIOD_W'(1)) ? '0 : phase_cur + PERIOD_W'(1);
          laps_q  <= ((phase_cur == period_cur - PERIOD_W'(1)) && (laps_cur != 2'd2)) ?
                     laps_cur + 2'd1 : laps_cur;
        end else begin
          phase_q <= step_dump ? '0 : phase_sum;
          laps_q  <= laps_cur;
        end
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 5'd1;
      end

      if (decide && step_dump) begin
        dump_end_q <= COUNT_W'(DUMP_LAT) + dump_len_cur - COUNT_W'(1);
      end else if (dump_end_cur != '0) begin
        dump_end_q <= dump_end_cur - COUNT_W'(1);
      end else begin
        dump_end_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Last-presented countdowns
  // ==========================================================================

  // A count is the number of cycles from now through the last cycle in which
  // an operation already scheduled presents a step on that bank or port.
  function automatic logic [COUNT_W-1:0] hold_max(input logic [COUNT_W-1:0] count, input logic set,
                                                  input logic [COUNT_W-1:0] value);
    logic [COUNT_W-1:0] aged;
    aged = (count == '0) ? '0 : count - COUNT_W'(1);
    return (set && (value > aged)) ? value : aged;
  endfunction

  logic [COUNT_W-1:0] dump_reach;

  assign dump_reach = COUNT_W'(DUMP_LAT - 1) + dump_len_cur;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fault_now) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) bank_count_q[b] <= '0;
      store_count_q <= '0;
      read_busy_q   <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        logic [COUNT_W-1:0] value;
        logic               set;
        value = '0;
        set   = 1'b0;
        if (decide && (op_cur.bank_a == BANK_W'(b) || (op_cur.use_b && op_cur.bank_b == BANK_W'(b)))) begin
          value = COUNT_W'(1);
          set   = 1'b1;
        end
        if (decide && (op_cur.bank_s == BANK_W'(b)) && elem_cur) begin
          value = COUNT_W'(STORE_LAT);
          set   = 1'b1;
        end
        if (decide && (op_cur.bank_s == BANK_W'(b)) && step_dump) begin
          value = dump_reach;
          set   = 1'b1;
        end
        bank_count_q[b] <= hold_max(bank_count_q[b], set, value);
      end
      store_count_q <= hold_max(
          store_count_q,
          decide && (elem_cur || step_dump),
          step_dump ? dump_reach : COUNT_W'(STORE_LAT)
      );
      read_busy_q <= decide;
    end
  end

  // ==========================================================================
  // Retire calendars
  // ==========================================================================

  // Entry i holds the operation that retires i cycles from now. Retires made
  // by a last store and by a last accumulator update keep separate calendars,
  // because one of each can fall in the same cycle.
  retire_t               store_cal_q   [RETIRE_DEPTH];
  retire_t               update_cal_q  [RETIRE_DEPTH];
  logic                  insert_store;
  logic                  insert_update;
  logic    [COUNT_W-1:0] retire_delay;
  logic                  retire_store;
  logic                  retire_update;

  always_comb begin
    insert_store  = 1'b0;
    insert_update = 1'b0;
    retire_delay  = COUNT_W'(UPDATE_LAT);
    if (decide && step_last) begin
      if (elem_cur) begin
        insert_store = 1'b1;
        retire_delay = COUNT_W'(STORE_LAT + 1);
      end else if (step_dump) begin
        insert_store = 1'b1;
        retire_delay = COUNT_W'(DUMP_LAT) + dump_len_cur;
      end else if (dump_end_cur > COUNT_W'(UPDATE_LAT)) begin
        insert_store = 1'b1;
        retire_delay = dump_end_cur;
      end else if (IS_MAC && (op_cur.op == 7'(MAC_SEARCH))) begin
        insert_update = 1'b1;
        retire_delay  = COUNT_W'(UPDATE_LAT + 1);
      end else begin
        insert_update = 1'b1;
      end
    end
  end

  // A fault keeps only the retires of the next cycle, which belong to stores
  // presented and updates made by the fault cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < RETIRE_DEPTH; i++) begin
        store_cal_q[i]  <= '0;
        update_cal_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < RETIRE_DEPTH; i++) begin
        if (insert_store && (retire_delay == COUNT_W'(i + 1))) begin
          store_cal_q[i] <= '{valid: 1'b1, pc: op_cur.pc};
        end else if ((i + 1 < RETIRE_DEPTH) && ((i == 0) || !fault_now)) begin
          store_cal_q[i] <= store_cal_q[i+1];
        end else begin
          store_cal_q[i] <= '0;
        end
        if (insert_update && (retire_delay == COUNT_W'(i + 1))) begin
          update_cal_q[i] <= '{valid: 1'b1, pc: op_cur.pc};
        end else if ((i + 1 < RETIRE_DEPTH) && ((i == 0) || !fault_now)) begin
          update_cal_q[i] <= update_cal_q[i+1];
        end else begin
          update_cal_q[i] <= '0;
        end
      end
    end
  end

  // The PCs are read by the bound retire monitor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ITCM_AW-1:0] retire_store_pc;
  logic [ITCM_AW-1:0] retire_update_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign retire_store     = store_cal_q[0].valid;
  assign retire_update    = update_cal_q[0].valid;
  assign retire_store_pc  = store_cal_q[0].pc;
  assign retire_update_pc = update_cal_q[0].pc;

  logic calendar_busy;

  always_comb begin
    calendar_busy = 1'b0;
    for (int unsigned i = 0; i < RETIRE_DEPTH; i++) begin
      calendar_busy |= store_cal_q[i].valid || update_cal_q[i].valid;
    end
  end

  // ==========================================================================
  // Faults and status
  // ==========================================================================
  vfault_e               cause_q;
  logic    [ITCM_AW-1:0] fault_pc_q;
  logic    [   XLEN-1:0] retired_q;
  logic                  clear_write;
  logic    [PAGE_AW-1:0] reg_offset;

  logic                  clear_pending_q;
  logic                  clear_now;

  assign reg_offset = regs.addr[PAGE_AW-1:0];
  assign clear_write = regs.req && regs.we && (reg_offset == VSEQ_CTRL) &&
                       regs.wdata[VSEQ_CTRL_CLEAR];

  // A CLEAR waits until the reads presented by the fault cycle have come
  // back, so their dropped data can never reach an operation started after it
  assign clear_now = faulted_q && (clear_write || clear_pending_q) && !reads_left_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      faulted_q       <= 1'b0;
      clear_pending_q <= 1'b0;
      cause_q         <= VFAULT_NONE;
      fault_pc_q      <= '0;
      irq_fault_o     <= 1'b0;
    end else begin
      irq_fault_o <= fault_now;
      if (fault_now) begin
        faulted_q  <= 1'b1;
        cause_q    <= refused_i ? VFAULT_REFUSED : VFAULT_CONFIG;
        fault_pc_q <= refused_i ? refused_pc_i : head.pc;
      end else if (clear_now) begin
        faulted_q       <= 1'b0;
        clear_pending_q <= 1'b0;
        cause_q         <= VFAULT_NONE;
        fault_pc_q      <= '0;
      end else if (faulted_q && clear_write) begin
        clear_pending_q <= 1'b1;
      end
    end
  end

  // Data that reached the lanes by the fault cycle still moves through the
  // datapath for a few cycles (three in the ALU, six up to the MAC dump), so
  // the store path stays closed that long even when CLEAR comes at once.
  localparam int unsigned SETTLE_W = 3;
  localparam logic [SETTLE_W-1:0] SETTLE_CYCLES = IS_MAC ? SETTLE_W'(6) : SETTLE_W'(3);

  logic [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (fault_now) begin
      settle_q <= SETTLE_CYCLES;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - SETTLE_W'(1);
    end
  end

  assign halt_o = fault_now || faulted_q || (settle_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      retired_q <= retired_q + XLEN'(retire_store) + XLEN'(retire_update);
    end
  end

  // ==========================================================================
  // Register page
  // ==========================================================================
  logic            reg_known;
  logic [XLEN-1:0] reg_value;
  logic [XLEN-1:0] status_word;

  always_comb begin
    status_word                           = '0;
    status_word[VSEQ_STATUS_FAULT]        = faulted_q;
    status_word[VSEQ_STATUS_BUSY]         = head_valid || sched_active_q || calendar_busy;
    status_word[VSEQ_STATUS_CAUSE_LSB+:2] = cause_q;
    status_word[VSEQ_STATUS_LEVEL_LSB+:3] = 3'(level_q);
  end

  always_comb begin
    reg_known = 1'b1;
    reg_value = '0;
    case (reg_offset)
      VSEQ_STATUS:   reg_value = status_word;
      VSEQ_FAULT_PC: reg_value = XLEN'(fault_pc_q);
      VSEQ_CTRL:     reg_value = '0;
      VSEQ_RETIRED:  reg_value = retired_q;
      VSEQ_ACC_OVF:  reg_value = XLEN'(acc_ovf_i);
      default:       reg_known = 1'b0;
    endcase
  end

  assign regs.err = regs.req && !reg_known;
  assign acc_ovf_clear_o = (regs.req && regs.we && (reg_offset == VSEQ_ACC_OVF)) ?
                           regs.wdata[NUM_ACCS-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      regs.rdata <= '0;
    end else if (regs.req && !regs.we) begin
      regs.rdata <= reg_known ? reg_value : '0;
    end else if (IS_MAC) begin
      // The MAC page ORs in the result FIFO's read data
      regs.rdata <= '0;
    end
  end

endmodule
