// ============================================================================
// mbp_vseq_step.sv  Step scheduler and bank countdowns of a sequencer
// ============================================================================

module mbp_vseq_step
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
#(
    parameter bit          IS_MAC     = 1'b0,
    parameter int unsigned STORE_LAT  = ALU_STORE_LAT,
    parameter int unsigned UPDATE_LAT = ALU_UPDATE_LAT,
    parameter int unsigned DUMP_LAT   = ALU_DUMP_LAT
) (
    input logic clk_i,
    input logic rst_ni,

    // Start of the head operation
    input logic    fault_i,
    input logic    op_start_i,
    // The step reads some fields of the head and of its decode
    /* verilator lint_off UNUSEDSIGNAL */
    input vinstr_t head_i,
    input vinfo_t  head_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input vcfg_t   cfg_i,

    // Step toward the datapath
    output vstep_t step_o,

    // Step of this cycle
    output logic               decide_o,
    output logic               active_o,
    output logic               last_o,
    output logic               dump_o,
    output logic               elem_o,
    output logic [ITCM_AW-1:0] pc_o,
    output logic [        2:0] log_k_o,
    output logic               bcast_o,
    output logic               bfly4_o,
    output logic               demap_o,

    // Retire of a last step that stores no elements
    output logic               acc_store_o,
    output logic [COUNT_W-1:0] acc_delay_o,

    // Countdowns for the start rule
    output logic [NUM_BANKS-1:0][COUNT_W-1:0] bank_count_o,
    output logic [  COUNT_W-1:0]              store_count_o,
    output logic                              read_busy_o,
    output logic                              bfly4_tail_o,
    output logic [  EARLY_W-1:0]              bfly4_late_o,
    output logic [  EARLY_W-1:0]              demap_late_o
);

  // Step of a starting or of a running operation
  typedef struct packed {
    logic                last;
    logic [2:0]          count;
    logic [PERIOD_W-1:0] phase_sum;
    logic                dump;
  } plan_t;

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
  // Step scheduler
  // ==========================================================================
  logic                  sched_active_q;
  logic   [  BANK_W-1:0] head_bank_a;
  logic   [  BANK_W-1:0] head_bank_b;
  logic   [  BANK_W-1:0] head_bank_s;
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
  logic                  bfly4_q;
  logic                  bfly4_cur;
  logic                  demap_q;
  logic                  demap_cur;
  logic   [ COUNT_W-1:0] store_lat_cur;
  logic                  decide;
  plan_t                 start_plan;
  plan_t                 run_plan;
  logic   [PERIOD_W-1:0] start_period;
  logic   [PERIOD_W-1:0] start_phase;
  logic   [         2:0] step_count;
  logic                  step_last;
  logic                  step_dump;

  assign head_bank_a = cfg_i.desc_a0[DESC0_BANK_LSB+:BANK_W];
  assign head_bank_b = cfg_i.desc_b0[DESC0_BANK_LSB+:BANK_W];
  assign head_bank_s = cfg_i.desc_s0[DESC0_BANK_LSB+:BANK_W];

  // Operation attributes as latched at the start
  always_comb begin
    op_cur = op_q;
    if (op_start_i) begin
      op_cur      = '0;
      op_cur.pc   = head_i.pc;
      op_cur.op   = head_i.func;
      op_cur.csrc = code_src_e'(head_i.mods[VMOD_CSRC_LSB+:2]);
      if (IS_MAC) begin
        op_cur.mode  = head_info_i.use_b ? LOAD_OPND : LOAD_ONE;
        op_cur.csrc  = CSRC_INSTR;
        op_cur.conj  = head_i.mods[VMOD_MAC_CONJ];
        op_cur.clear = head_i.mods[VMOD_MAC_CLR];
      end else begin
        op_cur.mode  = load_mode_e'(head_i.mods[VMOD_LOAD_LSB+:2]);
        op_cur.conj  = head_i.operand[VOPND_CONJ];
        op_cur.clear = head_i.mods[VMOD_CLR];
      end
      op_cur.use_b      = head_info_i.use_b;
      op_cur.store      = head_info_i.elem;
      op_cur.log_c      = head_info_i.log_c;
      op_cur.shift      = cfg_i.post[POST_SHIFT_LSB+:POST_SHIFT_W];
      op_cur.code_instr = cfg_i.code[ALU_ACCS*CODE_W-1:0];
      op_cur.ctx_base   = cfg_i.ctx_base;
      op_cur.operand    = head_i.operand[VOPND_THR_W-1:0];
      op_cur.bfly_base  = head_i.operand[BFLY_BASE_LSB+:TWIDDLE_AW];
      op_cur.bank_a     = head_bank_a;
      op_cur.bank_b     = head_bank_b;
      op_cur.bank_s     = head_bank_s;
      op_cur.desc_a     = make_desc(cfg_i.desc_a0, cfg_i.desc_a1);
      op_cur.desc_b     = make_desc(cfg_i.desc_b0, cfg_i.desc_b1);
      op_cur.desc_s     = make_desc(cfg_i.desc_s0, cfg_i.desc_s1);
      if (IS_MAC) begin
        op_cur.demap_amp    = cfg_i.demap_scale[DEMAP_AMP_W-1:0];
        op_cur.demap_shift  = cfg_i.demap_scale[DEMAP_SHIFT_LSB+:DEMAP_SHIFT_W];
        op_cur.demap_weight = cfg_i.demap_weight;
      end
    end
  end

  assign start_period = cfg_i.post[POST_PERIOD_LSB+:PERIOD_W];

  // A broadcast period counts n - 6 modulo P, from -6
  assign start_phase = head_info_i.bcast ? start_period - PERIOD_W'(6) : '0;

  assign remaining_cur = op_start_i ? head_i.len : remaining_q;
  assign log_e_cur = op_start_i ? head_info_i.log_e : log_e_q;
  assign log_k_cur = op_start_i ? head_info_i.log_k : log_k_q;
  assign period_cur = op_start_i ? start_period : period_q;
  assign bcast_cur = op_start_i ? head_info_i.bcast : bcast_q;
  assign paced_cur = op_start_i ? (head_info_i.dumps && !head_info_i.bcast) : paced_q;
  assign elem_cur = op_start_i ? head_info_i.elem : elem_q;
  assign bfly4_cur = IS_MAC && (op_start_i ? head_info_i.bfly4 : bfly4_q);
  assign demap_cur = IS_MAC && (op_start_i ? head_info_i.demap : demap_q);
  assign store_lat_cur = bfly4_cur ? COUNT_W'(MAC_BFLY4_STORE_LAT) :
                         demap_cur ? COUNT_W'(MAC_DEMAP_STORE_LAT) : COUNT_W'(STORE_LAT);
  assign dump_len_cur = op_start_i ? head_info_i.dump_len : dump_len_q;
  assign dumped_cur = op_start_i ? 1'b0 : dumped_q;
  assign dump_end_cur = op_start_i ? '0 : dump_end_q;
  assign element_cur = op_start_i ? '0 : element_q;
  assign laps_cur = op_start_i ? 2'd0 : laps_q;

  assign phase_cur = op_start_i ? start_phase : phase_q;

  assign decide     = (op_start_i && !head_info_i.cfg_err) ||
                      (sched_active_q && (wait_q == '0) && !fault_i);

  // The start decision arrives late, so the step is planned both ways
  assign start_plan = plan_step(
      head_i.len,
      head_info_i.log_e,
      start_phase,
      start_period,
      head_info_i.dumps && !head_info_i.bcast,
      head_info_i.bcast,
      2'd0
  );
  assign run_plan = plan_step(remaining_q, log_e_q, phase_q, period_q, paced_q, bcast_q, laps_q);

  assign step_last = op_start_i ? start_plan.last : run_plan.last;
  assign step_count = op_start_i ? start_plan.count : run_plan.count;
  assign phase_sum = op_start_i ? start_plan.phase_sum : run_plan.phase_sum;
  assign step_dump = op_start_i ? start_plan.dump : run_plan.dump;

  always_comb begin
    step_o           = op_cur;
    step_o.valid     = decide;
    step_o.count     = bfly4_cur ? 3'd2 : step_count;
    step_o.first     = op_start_i;
    step_o.last      = step_last;
    step_o.clear     = op_start_i && op_cur.clear;
    step_o.dump      = step_dump;
    step_o.dump_open = step_dump && !dumped_cur;
    step_o.dump_acc  = phase_cur[5:3];
    step_o.index     = element_cur;
    for (int unsigned j = 0; j < ALU_ACCS; j++) begin
      step_o.acc_en[j] = !bcast_cur || (element_cur >= VLEN_W'(7 + 8 * j));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fault_i) begin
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
      bfly4_q        <= 1'b0;
      demap_q        <= 1'b0;
    end else begin
      if (op_start_i) begin
        op_q       <= op_cur;
        log_e_q    <= log_e_cur;
        log_k_q    <= log_k_cur;
        period_q   <= period_cur;
        bcast_q    <= bcast_cur;
        paced_q    <= paced_cur;
        elem_q     <= elem_cur;
        bfly4_q    <= bfly4_cur;
        demap_q    <= demap_cur;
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

  logic [COUNT_W-1:0] bank_count_q  [NUM_BANKS];
  logic [COUNT_W-1:0] store_count_q;
  logic               read_busy_q;
  logic [COUNT_W-1:0] dump_reach;

  assign dump_reach = COUNT_W'(DUMP_LAT - 1) + dump_len_cur;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fault_i) begin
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
          value = store_lat_cur;
          set   = 1'b1;
        end
        if (decide && (op_cur.bank_s == BANK_W'(b)) && step_dump) begin
          value = dump_reach;
          set   = 1'b1;
        end
        bank_count_q[b] <= hold_max(bank_count_q[b], set, value);
      end
      store_count_q <= hold_max(
          store_count_q, decide && (elem_cur || step_dump), step_dump ? dump_reach : store_lat_cur
      );
      read_busy_q <= decide;
    end
  end

  // ==========================================================================
  // Last element group and retire of a radix-4 butterfly
  // ==========================================================================

  // The second butterfly of the last pair takes the lanes one cycle after
  // the last read step, so the cycle after read_busy_o still holds off any
  // operation but a BFLY4. Bit k of bfly4_late_o marks a BFLY4 retire at
  // least UPDATE_LAT + 1 + k cycles away. Bits 2 and up are clear by the
  // time an operation other than BFLY4 can start, three cycles after the
  // last read step, when the retire is nine cycles away.
  if (IS_MAC) begin : g_bfly4
    logic               bfly4_last_q;
    logic               bfly4_tail_q;
    logic [COUNT_W-1:0] bfly4_retire_q;
    logic [EARLY_W-1:0] bfly4_late_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || fault_i) begin
        bfly4_last_q   <= 1'b0;
        bfly4_tail_q   <= 1'b0;
        bfly4_retire_q <= '0;
        bfly4_late_q   <= '0;
      end else begin
        bfly4_last_q <= decide && step_last && bfly4_cur;
        bfly4_tail_q <= bfly4_last_q;
        if (decide && step_last && bfly4_cur) begin
          bfly4_retire_q <= COUNT_W'(MAC_BFLY4_STORE_LAT);
        end else if (bfly4_retire_q != '0) begin
          bfly4_retire_q <= bfly4_retire_q - COUNT_W'(1);
        end
        for (int unsigned k = 0; k < EARLY_W; k++) begin
          bfly4_late_q[k] <= (decide && step_last && bfly4_cur) ||
                             (bfly4_retire_q >= COUNT_W'(UPDATE_LAT + 2 + k));
        end
      end
    end

    assign bfly4_tail_o = bfly4_tail_q;
    assign bfly4_late_o = bfly4_late_q;
  end else begin : g_no_bfly4
    assign bfly4_tail_o = 1'b0;
    assign bfly4_late_o = '0;
  end

  // ==========================================================================
  // Retire of a demapper
  // ==========================================================================

  // Bit k of demap_late_o marks a DEMAP retire at least UPDATE_LAT + 1 + k
  // cycles away. The next operation can start two cycles after the last read
  // step, when the retire is 11 cycles away, so every bit is in use.
  if (IS_MAC) begin : g_demap
    logic [COUNT_W-1:0] demap_retire_q;
    logic [EARLY_W-1:0] demap_late_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || fault_i) begin
        demap_retire_q <= '0;
        demap_late_q   <= '0;
      end else begin
        if (decide && step_last && demap_cur) begin
          demap_retire_q <= COUNT_W'(MAC_DEMAP_STORE_LAT);
        end else if (demap_retire_q != '0) begin
          demap_retire_q <= demap_retire_q - COUNT_W'(1);
        end
        for (int unsigned k = 0; k < EARLY_W; k++) begin
          demap_late_q[k] <= (decide && step_last && demap_cur) ||
                             (demap_retire_q >= COUNT_W'(UPDATE_LAT + 2 + k));
        end
      end
    end

    assign demap_late_o = demap_late_q;
  end else begin : g_no_demap
    assign demap_late_o = '0;
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) bank_count_o[b] = bank_count_q[b];
  end

  assign store_count_o = store_count_q;
  assign read_busy_o   = read_busy_q;

  // ==========================================================================
  // Retire of a last step without element stores
  // ==========================================================================

  // A dump, or one still being written, retires with its last store, any
  // other operation with its last accumulator update
  always_comb begin
    acc_store_o = 1'b1;
    acc_delay_o = dump_end_cur;
    if (step_dump) begin
      acc_delay_o = COUNT_W'(DUMP_LAT) + dump_len_cur;
    end else if (dump_end_cur <= COUNT_W'(UPDATE_LAT)) begin
      acc_store_o = 1'b0;
      if (IS_MAC && (op_cur.op == 7'(MAC_SEARCH))) begin
        acc_delay_o = COUNT_W'(UPDATE_LAT + 1);
      end else begin
        acc_delay_o = COUNT_W'(UPDATE_LAT);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign decide_o = decide;
  assign active_o = sched_active_q;
  assign last_o   = step_last;
  assign dump_o   = step_dump;
  assign elem_o   = elem_cur;
  assign pc_o     = op_cur.pc;
  assign log_k_o  = log_k_cur;
  assign bcast_o  = bcast_cur;
  assign bfly4_o  = bfly4_cur;
  assign demap_o  = demap_cur;

endmodule
