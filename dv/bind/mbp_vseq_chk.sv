// ============================================================================
// mbp_vseq_chk.sv  Sequencer queue, step and fault assertions
// ============================================================================

module mbp_vseq_chk
  import mbp_pkg::*;
(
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
    input logic       retire_update_i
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

endmodule
