// ============================================================================
// mbp_vseq_chk.sv  Sequencer queue, step and fault assertions
// ============================================================================

module mbp_vseq_chk
  import mbp_pkg::*;
#(
    parameter bit IS_MAC = 1'b0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] level_i,
    input logic       push_i,
    input logic       push_ok_i,
    input logic       pop_i,
    input logic       started_i,
    input logic       faulted_i,
    input logic       fault_now_i,
    input logic       clear_i,
    input logic       reads_left_i,
    input logic       decide_i,
    input logic       op_start_i,
    input logic       sched_active_i,
    input logic [2:0] log_k_i,
    input logic       retire_store_i,
    input logic       retire_update_i,

    // Radix-4 butterflies
    input logic               halt_i,
    input logic               cfg_fault_i,
    input logic [ITCM_AW-1:0] head_pc_i,
    input logic               head_bfly4_i,
    input logic               head_use_s_i,
    input logic [        4:0] head_first_store_i,
    input logic               step_last_i,
    input logic               step_bfly4_i,
    input logic [        2:0] step_count_i,
    input logic [ VLEN_W-1:0] step_index_i,
    input logic [ITCM_AW-1:0] retire_store_pc_i,
    input logic [ITCM_AW-1:0] retire_update_pc_i,

    // Demapper
    input logic       head_demap_i,
    input logic       step_demap_i,
    input logic [2:0] step_operand_i
);

  // ==========================================================================
  // Queue
  // ==========================================================================
  level_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_i <= 3'(VQ_DEPTH))
  else $error("vseq: queue level %0d over %0d", level_i, VQ_DEPTH);

  no_push_faulted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) faulted_i |-> !push_ok_i)
  else $error("vseq: push taken while faulted");

  no_push_in_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_now_i |-> !push_ok_i)
  else $error("vseq: push taken in the fault cycle");

  started_follows_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |=> started_i)
  else $error("vseq: started missing after a start");

  started_only_after_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_i |-> $past(pop_i))
  else $error("vseq: started without a start");

  level_tracks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      fault_now_i
  ) |-> level_i == $past(
      level_i
  ) - 3'($past(
      pop_i
  )) + 3'($past(
      push_ok_i
  )))
  else $error("vseq: queue level does not follow pushes and starts");

  // ==========================================================================
  // Faults
  // ==========================================================================
  // A CLEAR may wait for reads still in flight, so it counts from its write
  logic clear_asked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !faulted_i) clear_asked <= 1'b0;
    else if (clear_i) clear_asked <= 1'b1;
  end

  fault_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      faulted_i && !clear_i && !clear_asked |=> faulted_i)
  else $error("vseq: fault dropped without CLEAR");

  queue_empty_after_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_now_i |=> level_i == '0)
  else $error("vseq: queue not emptied by a fault");

  // Reads presented by the fault cycle return by F+3, so a CLEAR written
  // from F+1 on waits at most 3 cycles
  clear_after_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(faulted_i) |-> $past(!reads_left_i))
  else $error("vseq: fault cleared with reads still to return");

  clear_takes_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) faulted_i && clear_i |-> ##[1:3] !faulted_i)
  else $error("vseq: CLEAR not in effect 3 cycles after its write");

  // Retires of the cycle after the fault still count
  nothing_while_faulted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) faulted_i |-> !decide_i && (!$past(
      faulted_i
  ) || (!retire_store_i && !retire_update_i)))
  else $error("vseq: step or retire while faulted");

  // ==========================================================================
  // Step intervals
  // ==========================================================================
  int unsigned since_step;
  int unsigned interval;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_step <= 0;
      interval   <= 1;
    end else begin
      since_step <= decide_i ? 1 : since_step + 1;
      if (op_start_i) interval <= 1 << log_k_i;
    end
  end

  step_on_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && !op_start_i |-> sched_active_i && since_step == interval)
  else $error("vseq: step %0d cycles after the previous one, interval %0d", since_step, interval);

  step_not_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_active_i && !fault_now_i && since_step == interval |-> decide_i)
  else $error("vseq: step missing at its interval");

  // ==========================================================================
  // Radix-4 butterflies and demapper
  // ==========================================================================
  if (IS_MAC) begin : g_bfly4
    localparam int unsigned BFLY4_STORE = 11;
    localparam int unsigned DEMAP_STORE = 12;
    localparam int unsigned HALT_AFTER = 10;

    // A BFLY4 or DEMAP holds back the retires of younger operations
    typedef struct {
      logic [ITCM_AW-1:0] pc;
      bit                 ordered;
    } started_t;

    logic        bfly4_last;
    longint      cycle;
    longint      last_store;
    int unsigned step_number;
    started_t    started     [$];

    assign bfly4_last = decide_i && step_last_i && step_bfly4_i;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cycle       <= 0;
        last_store  <= -1;
        step_number <= 0;
      end else begin
        cycle <= cycle + 1;
        if (bfly4_last) last_store <= cycle + BFLY4_STORE;
        if (decide_i) step_number <= op_start_i ? 1 : step_number + 1;
      end
    end

    // An operation other than BFLY4 starts two cycles after the last read
    // step of a BFLY4 at the earliest
    bfly4_last_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni) op_start_i && $past(
        bfly4_last, 2
    ) |-> head_bfly4_i)
    else $error("vseq: operation started while a BFLY4's last group holds the lanes");

    bfly4_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decide_i && step_bfly4_i |-> step_count_i == 3'd2 &&
        step_index_i == VLEN_W'(op_start_i ? 0 : step_number))
    else $error("vseq: BFLY4 step of %0d elements at index %0d", step_count_i, step_index_i);

    // A first store never meets the last store of a BFLY4
    bfly4_store_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        op_start_i && !cfg_fault_i && head_use_s_i && head_first_store_i != '1 |->
        cycle + longint'(head_first_store_i) > last_store)
    else $error("vseq: first store at or before the last store of a BFLY4");

    // Data decided before a fault comes to the store port up to ten cycles
    // later, the words of a DEMAP step last
    bfly4_fault_halt :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fault_now_i |-> halt_i [* HALT_AFTER + 1])
    else $error("vseq: store path open within %0d cycles of a fault", HALT_AFTER);

    // Started operations in program order. A retire takes the oldest entry
    // with its PC, and no BFLY4 or DEMAP may be older than it.
    function automatic bit take_retire(inout started_t list[$], input logic [ITCM_AW-1:0] pc);
      for (int k = 0; k < list.size(); k++) begin
        if (list[k].pc == pc) begin
          list.delete(k);
          return 1'b1;
        end
        if (list[k].ordered) return 1'b0;
      end
      return 1'b1;
    endfunction

    logic fault_seen;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        started.delete();
        fault_seen <= 1'b0;
      end else begin
        if (retire_store_i && !take_retire(started, retire_store_pc_i)) begin
          $error("vseq: retire of %0h before an older BFLY4 or DEMAP", retire_store_pc_i);
        end
        if (retire_update_i && !take_retire(started, retire_update_pc_i)) begin
          $error("vseq: retire of %0h before an older BFLY4 or DEMAP", retire_update_pc_i);
        end
        // Operations that had not retired by F+1 never do
        if (fault_seen) started.delete();
        fault_seen <= fault_now_i;
        if (op_start_i && !cfg_fault_i) begin
          started.push_back('{pc: head_pc_i, ordered: head_bfly4_i || head_demap_i});
        end
      end
    end

    // ------------------------------------------------------------------------
    // Demapper steps, S slots and retire
    // ------------------------------------------------------------------------
    typedef struct {
      longint             cycle;
      logic [ITCM_AW-1:0] pc;
    } due_t;

    logic   [ITCM_AW-1:0] demap_pc;
    logic   [ITCM_AW-1:0] demap_pc_q;
    logic   [ VLEN_W-1:0] demap_next;
    longint               demap_slot;
    due_t                 demap_due  [$];

    assign demap_pc = op_start_i ? head_pc_i : demap_pc_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        demap_pc_q <= '0;
        demap_next <= '0;
        demap_slot <= -1;
      end else begin
        demap_pc_q <= demap_pc;
        if (decide_i && step_demap_i) begin
          demap_next <= step_index_i + VLEN_W'(step_count_i);
          demap_slot <= cycle + DEMAP_STORE;
        end
      end
    end

    // The last step retires 13 cycles after its decision, unless a fault
    // comes more than one cycle before that
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        demap_due.delete();
      end else begin
        if (demap_due.size() != 0 && demap_due[0].cycle == cycle) begin
          if (!retire_store_i || retire_store_pc_i != demap_due[0].pc) begin
            $error("vseq: DEMAP at %0h does not retire 13 cycles after its last step",
                   demap_due[0].pc);
          end
          void'(demap_due.pop_front());
        end
        if (fault_now_i) begin
          while (demap_due.size() != 0 && demap_due[$].cycle > cycle + 1) begin
            void'(demap_due.pop_back());
          end
        end
        if (decide_i && step_demap_i && step_last_i) begin
          demap_due.push_back('{cycle: cycle + DEMAP_STORE + 1, pc: demap_pc});
        end
      end
    end

    // A step carries up to 4 symbols, or 2 at 64QAM, from where the last one
    // ended
    demap_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decide_i && step_demap_i |-> step_count_i != '0 &&
        step_count_i <= ((step_operand_i[1:0] == DEMAP_QAM64) ? 3'd2 : 3'd4) &&
        step_index_i == (op_start_i ? '0 : demap_next))
    else $error("vseq: DEMAP step of %0d symbols at index %0d", step_count_i, step_index_i);

    // The S port is held in t+12 of every step, also of one without a word
    demap_store_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        op_start_i && !cfg_fault_i && head_use_s_i && head_first_store_i != '1 |->
        cycle + longint'(head_first_store_i) > demap_slot)
    else $error("vseq: first store at or before the last S slot of a DEMAP");
  end

endmodule
