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
  logic                 faulted;
  logic                 fault_now;

  assign head = head_q;
  assign head_valid = (level_q != '0);
  assign level_after_pop = level_q - QCNT_W'(pop);
  assign push_ok = vq.push && !faulted && !fault_now && (level_after_pop != QCNT_W'(VQ_DEPTH));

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
  // head_q), and the start decision is kept out of the entry enables. The
  // MAC queue writes it in every cycle, pushed or not, so the late push stays
  // off its enables too.
  always_ff @(posedge clk_i) begin
    if (IS_MAC || vq.push) queue_q[wr_q] <= vq.instr;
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

  // The reset is the else branch here, so that the configuration block below
  // holds the only if (!rst_ni) line of this file, which a mutant row finds
  // by its text.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      vq.full    <= !fault_now && (level_after_pop + QCNT_W'(push_ok) == QCNT_W'(VQ_DEPTH));
      vq.started <= pop;
      vq.dropped <= vq.push && !push_ok;
    end else begin
      vq.full    <= 1'b0;
      vq.started <= 1'b0;
      vq.dropped <= 1'b0;
    end
  end

  assign vq.faulted = faulted;

  // ==========================================================================
  // Configuration and decode
  // ==========================================================================
  vcfg_t                  cfg_q;
  vcfg_t                  cfg_head;
  vcfg_t                  cfg_next;
  vinfo_t                 stay_info;
  vinfo_t                 next_info;
  vinfo_t                 stay_info_q;
  vinfo_t                 next_info_q;
  logic                   popped_q;
  vinfo_t                 head_info;
  logic                   cfg_start;
  logic   [NUM_BANKS-1:0] bank_a_hot_q;
  logic   [NUM_BANKS-1:0] bank_b_hot_q;
  logic   [NUM_BANKS-1:0] bank_s_hot_q;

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

    // Demapper registers of the MAC cluster
    if (IS_MAC && head_valid && (head.vclass == VCLASS_CFG)) begin
      if (head.func == 7'(VCFG_DEMAP_SCALE)) cfg_head.demap_scale = head.data;
      if (head.func == 7'(VCFG_DEMAP_WEIGHT)) cfg_head.demap_weight = head.data[IQ_W-1:0];
    end
  end

  assign cfg_next = cfg_start ? cfg_head : cfg_q;

  mbp_vseq_decode #(
      .IS_MAC   (IS_MAC),
      .STORE_LAT(STORE_LAT),
      .DUMP_LAT (DUMP_LAT)
  ) u_decode (
      .cfg_i      (cfg_head),
      .stay_head_i(stay_head),
      .next_head_i(next_head),
      .stay_info_o(stay_info),
      .next_info_o(next_info)
  );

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
      stay_info_q  <= stay_info;
      next_info_q  <= next_info;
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
  logic   [NUM_BANKS-1:0][COUNT_W-1:0] bank_count;
  logic   [  COUNT_W-1:0]              store_count;
  logic                                read_busy;
  logic                                sched_active;
  logic                                op_ready;
  logic                                op_start;
  logic                                cfg_fault;
  logic   [NUM_BANKS-1:0]              bank_read_free;
  vinfo_t                              info_choice    [2];
  logic   [          1:0]              ready_choice;
  logic   [          1:0]              rules_choice;
  logic   [          1:0]              order_choice;
  logic                                bfly4_tail;
  logic   [  EARLY_W-1:0]              bfly4_late;
  logic   [  EARLY_W-1:0]              demap_late;

  // Each bank is compared first and the configured banks then pick a result
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_read_free[b] = (bank_count[b] <= COUNT_W'(1));
    end
  end

  // Both registered heads are checked, and popped_q picks the answer last,
  // so the pick stays off the bank comparisons
  assign info_choice[0] = stay_info_q;
  assign info_choice[1] = next_info_q;

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      logic [NUM_BANKS-1:0] bank_store_free;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        bank_store_free[b] = (bank_count[b] <= info_choice[c].first_store);
      end
      rules_choice[c] = !info_choice[c].is_cfg &&
          (!info_choice[c].use_b || ((bank_b_hot_q & bank_read_free) != '0)) &&
          (!info_choice[c].use_s || ((bank_s_hot_q & bank_store_free) != '0)) &&
          (store_count <= info_choice[c].first_store) &&
          (!bfly4_tail || info_choice[c].bfly4);
      order_choice[c] = (((bfly4_late | demap_late) & info_choice[c].retire_early) == '0);
      ready_choice[c] = rules_choice[c] && order_choice[c];
    end
  end

  assign op_ready = head_valid && !sched_active && !read_busy &&
                    ((bank_a_hot_q & bank_read_free) != '0) && ready_choice[popped_q];

  // Nothing starts in a cycle that reports a refused step
  assign op_start = op_ready && !refused_i && !faulted;
  assign cfg_fault = op_start && head_info.cfg_err;
  assign pop = op_start || cfg_start;
  assign fault_now = !faulted && (refused_i || cfg_fault);
  assign flush_o = fault_now;

  // Rule 5 alone holds the head, and a DEMAP's retire is one it waits for.
  // Read by the bound cover only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic demap_held;
  /* verilator lint_on UNUSEDSIGNAL */

  assign demap_held = head_valid && !sched_active && !read_busy && !faulted &&
                      ((bank_a_hot_q & bank_read_free) != '0) && rules_choice[popped_q] &&
                      !order_choice[popped_q] && ((demap_late & head_info.retire_early) != '0);

  // ==========================================================================
  // Step scheduler
  // ==========================================================================
  logic               decide;
  logic               step_last;
  logic               step_elem;
  logic [ITCM_AW-1:0] step_pc;
  logic               acc_store;
  logic [COUNT_W-1:0] acc_delay;

  // Read by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        2:0] log_k_cur;
  logic               bcast_cur;
  logic               step_dump;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               step_bfly4;
  logic               step_demap;

  mbp_vseq_step #(
      .IS_MAC    (IS_MAC),
      .STORE_LAT (STORE_LAT),
      .UPDATE_LAT(UPDATE_LAT),
      .DUMP_LAT  (DUMP_LAT)
  ) u_step (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fault_i      (fault_now),
      .op_start_i   (op_start),
      .head_i       (head),
      .head_info_i  (head_info),
      .cfg_i        (cfg_q),
      .step_o       (step_o),
      .decide_o     (decide),
      .active_o     (sched_active),
      .last_o       (step_last),
      .dump_o       (step_dump),
      .elem_o       (step_elem),
      .pc_o         (step_pc),
      .log_k_o      (log_k_cur),
      .bcast_o      (bcast_cur),
      .bfly4_o      (step_bfly4),
      .demap_o      (step_demap),
      .acc_store_o  (acc_store),
      .acc_delay_o  (acc_delay),
      .bank_count_o (bank_count),
      .store_count_o(store_count),
      .read_busy_o  (read_busy),
      .bfly4_tail_o (bfly4_tail),
      .bfly4_late_o (bfly4_late),
      .demap_late_o (demap_late)
  );

  // ==========================================================================
  // Retire calendars
  // ==========================================================================
  logic               insert_store;
  logic               insert_update;
  logic [COUNT_W-1:0] retire_delay;
  logic               retire_store;
  logic               retire_update;
  logic               calendar_busy;
  logic               busy;

  // The PCs are read by the bound retire monitor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ITCM_AW-1:0] retire_store_pc;
  logic [ITCM_AW-1:0] retire_update_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    insert_store  = 1'b0;
    insert_update = 1'b0;
    retire_delay  = COUNT_W'(UPDATE_LAT);
    if (decide && step_last) begin
      if (step_elem) begin
        insert_store = 1'b1;
        retire_delay = step_bfly4 ? COUNT_W'(MAC_BFLY4_STORE_LAT + 1) :
                       step_demap ? COUNT_W'(MAC_DEMAP_STORE_LAT + 1) : COUNT_W'(STORE_LAT + 1);
      end else begin
        insert_store  = acc_store;
        insert_update = !acc_store;
        retire_delay  = acc_delay;
      end
    end
  end

  assign busy = head_valid || sched_active || calendar_busy;

  mbp_vseq_calendar u_calendar (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fault_i           (fault_now),
      .insert_store_i    (insert_store),
      .insert_update_i   (insert_update),
      .delay_i           (retire_delay),
      .pc_i              (step_pc),
      .retire_store_o    (retire_store),
      .retire_store_pc_o (retire_store_pc),
      .retire_update_o   (retire_update),
      .retire_update_pc_o(retire_update_pc),
      .busy_o            (calendar_busy)
  );

  // ==========================================================================
  // Faults and register page
  // ==========================================================================

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic clear_write;
  /* verilator lint_on UNUSEDSIGNAL */

  mbp_vseq_regs #(
      .IS_MAC  (IS_MAC),
      .NUM_ACCS(NUM_ACCS),
      .LEVEL_W (QCNT_W)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs           (regs),
      .fault_i        (fault_now),
      .refused_i      (refused_i),
      .refused_pc_i   (refused_pc_i),
      .head_pc_i      (head.pc),
      .reads_left_i   (reads_left_i),
      .faulted_o      (faulted),
      .clear_write_o  (clear_write),
      .halt_o         (halt_o),
      .irq_fault_o    (irq_fault_o),
      .busy_i         (busy),
      .level_i        (level_q),
      .retire_store_i (retire_store),
      .retire_update_i(retire_update),
      .acc_ovf_i      (acc_ovf_i),
      .acc_ovf_clear_o(acc_ovf_clear_o)
  );

endmodule
