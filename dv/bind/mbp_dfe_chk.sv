// ============================================================================
// mbp_dfe_chk.sv  Front-end channel FIFO, input and buffer assertions
// ============================================================================

module mbp_dfe_chk
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Channel control and antenna input
    input logic enable,
    input logic in_reset,
    input logic tvalid,
    input logic tready,

    // Queues
    input logic in_push,
    input logic in_pop,
    input logic in_full,
    input logic in_empty,
    input logic out_push,
    input logic out_pop,
    input logic out_full,
    input logic out_empty,

    // Outputs and their fate
    input logic                      arrive,
    input logic [SAMPLE_INDEX_W-1:0] arrive_index,
    input logic                      lost,
    input logic                      overrun,
    input logic                      present,
    input logic [SAMPLE_INDEX_W-1:0] present_index,
    input logic [        BANK_W-1:0] present_bank,
    input logic                      write,
    input logic                      open,

    // Ownership
    input owner_e [NUM_BANKS-1:0] owner,
    input logic                   fe_refused,

    // Trigger unit reports
    input logic                      stored,
    input logic                      running,
    input logic [SAMPLE_INDEX_W-1:0] next_index,
    input logic [SAMPLE_INDEX_W-1:0] guard_index
);

  typedef logic [SAMPLE_INDEX_W-1:0] index_t;

  localparam int unsigned OUT_DEPTH = 8;

  // ==========================================================================
  // Queues
  // ==========================================================================
  input_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_push |-> !in_full)
  else mbp_tb_pkg::note_error($sformatf("%m: push into the full input FIFO"));

  input_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_pop |-> !in_empty)
  else mbp_tb_pkg::note_error($sformatf("%m: pop from the empty input FIFO"));

  output_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> !out_full || out_pop)
  else mbp_tb_pkg::note_error($sformatf("%m: push into the full output FIFO"));

  output_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_pop |-> !out_empty)
  else mbp_tb_pkg::note_error($sformatf("%m: pop from the empty output FIFO"));

  // ==========================================================================
  // Antenna input
  // ==========================================================================
  no_beat_in_reset_or_disabled :
  assert property (@(posedge clk_i) tvalid && tready |-> rst_ni && enable && !in_reset)
  else mbp_tb_pkg::note_error($sformatf("%m: beat accepted in reset or while disabled"));

  ready_while_running :
  assert property (@(posedge clk_i) tready == (rst_ni && enable && !in_reset))
  else mbp_tb_pkg::note_error($sformatf("%m: tready differs from enabled and out of reset"));

  // ==========================================================================
  // Buffer writes
  // ==========================================================================
  one_sample_opening_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) present |-> write && open)
  else mbp_tb_pkg::note_error($sformatf("%m: step is not an opening write"));

  no_step_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) present |-> !in_reset)
  else mbp_tb_pkg::note_error($sformatf("%m: step presented while the channel is in reset"));

  // A step presented in a hard reset cycle is dropped
  write_into_owned_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && present |=> owner[$past(
      present_bank
  )] == OWNER_FE)
  else mbp_tb_pkg::note_error($sformatf("%m: step entered a bank that FE does not own"));

  never_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fe_refused)
  else mbp_tb_pkg::note_error($sformatf("%m: front-end step refused"));

  lost_output_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni || in_reset) rst_ni && lost |=> overrun)
  else mbp_tb_pkg::note_error($sformatf("%m: lost output without an overrun"));

  logic input_lost;

  assign input_lost = tvalid && tready && in_full;

  lost_input_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) input_lost |-> overrun)
  else mbp_tb_pkg::note_error($sformatf("%m: lost input beat without an overrun"));

  overrun_only_on_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overrun |-> input_lost || $past(rst_ni && lost))
  else mbp_tb_pkg::note_error($sformatf("%m: overrun without a lost sample"));

  // ==========================================================================
  // Running report
  // ==========================================================================

  // A stopped channel must stay stopped until it is enabled, because the
  // interrupt guard ignores it and a later store could start a late job
  running_while_accepting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_push |-> running)
  else mbp_tb_pkg::note_error($sformatf("%m: input accepted while not running"));

  running_while_computing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || in_reset) arrive |-> running)
  else mbp_tb_pkg::note_error($sformatf("%m: filter output while not running"));

  running_while_storing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) present || stored |-> running)
  else mbp_tb_pkg::note_error($sformatf("%m: sample stored while not running"));

  running_starts_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running ##1 running |-> enable && !in_reset)
  else mbp_tb_pkg::note_error($sformatf("%m: running without an enable"));

  // ==========================================================================
  // Trigger indices
  // ==========================================================================

  // Index x is before y when (y - x) mod 2^48 lies in 1 to 2^47
  index_t guard_lag;

  assign guard_lag = next_index - guard_index;

  guard_not_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      guard_lag == '0 || (guard_lag[SAMPLE_INDEX_W-1] && guard_lag[SAMPLE_INDEX_W-2:0] != '0))
  else
    mbp_tb_pkg::note_error(
        $sformatf(
        "%m: guard index %0h before next index %0h", $sampled(guard_index), $sampled(next_index)));

  // ==========================================================================
  // Index continuity
  // ==========================================================================

  // Every output that leaves the filter is stored once, in index order, or is
  // lost. A channel reset discards the rest.
  index_t waiting[$];
  index_t next_arrival;
  logic started;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || in_reset) begin
      waiting.delete();
      started <= 1'b0;
    end else begin
      if (arrive) begin
        if (started && arrive_index != next_arrival) begin
          mbp_tb_pkg::note_error(
              $sformatf("%m: output index %0d follows %0d", arrive_index, next_arrival - 1));
        end
        started <= 1'b1;
        next_arrival <= arrive_index + 1'b1;
        if (!lost) begin
          waiting.push_back(arrive_index);
        end
      end
      if (present) begin
        if (waiting.size() == 0) begin
          mbp_tb_pkg::note_error($sformatf("%m: step without an output"));
        end else begin
          if (present_index != waiting[0]) begin
            mbp_tb_pkg::note_error(
                $sformatf("%m: stored index %0d, expected %0d", present_index, waiting[0]));
          end
          void'(waiting.pop_front());
        end
      end
      if (waiting.size() > OUT_DEPTH) begin
        mbp_tb_pkg::note_error($sformatf("%m: %0d outputs waiting", waiting.size()));
      end
    end
  end

endmodule
