// ============================================================================
// mbp_dfe_formal_sva.sv  Front-end store proof properties as concurrent assertions
// ============================================================================

module mbp_dfe_formal_sva
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration and counter
    input dfe_cfg_t            cfg_i,
    input logic                count_lo_we_i,
    input logic                count_hi_we_i,
    input logic     [XLEN-1:0] count_wdata_i,
    input index_t              count_i,

    // Antenna input
    input logic tvalid_i,
    input logic tready_i,

    // Ownership in effect, and a lower-numbered channel on the same bank
    input owner_e [NUM_BANKS-1:0] owner_i,
    input logic   [NUM_BANKS-1:0] pending_i,
    input owner_e                 pending_owner_i,
    input logic                   yield_i,
    input logic   [   BANK_W-1:0] request_bank_i,

    // Buffer write step
    input logic                req_i,
    input logic                open_i,
    input logic                write_i,
    input logic [  BANK_W-1:0] bank_i,
    input logic [OFFSET_W-1:0] offset_i,
    input logic [         2:0] count_step_i,

    // Trigger reports and overrun
    input logic   stored_i,
    input index_t stored_index_i,
    input index_t next_index_i,
    input index_t guard_index_i,
    input logic   running_i,
    input logic   overrun_i,
    input index_t lost_index_i,

    // Output FIFO state
    input logic out_empty_i
);

  // ==========================================================================
  // Reference, watching every output it can
  // ==========================================================================

  // The reference follows the filter's timing, so its checks are left out
  // while the resampler is on
  logic                   filtering;
  logic   [NUM_BANKS-1:0] fe_next;
  logic   [NUM_BANKS-1:0] taken;
  logic                   running;
  logic                   holding;
  logic                   in_lost;
  logic                   present;
  logic   [   BANK_W-1:0] present_bank;
  logic                   out_lost;
  logic                   overrun;
  index_t                 count;
  index_t                 accept_count;
  index_t                 front;
  logic                   watch_present;
  logic                   watch_waiting;
  logic                   watch_stored;
  logic                   watch_lost;
  index_t                 watch_index;
  logic   [   BANK_W-1:0] watch_bank;
  logic   [ OFFSET_W-1:0] watch_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   due;
  logic                   out_empty;
  logic   [          4:0] watch_age;
  /* verilator lint_on UNUSEDSIGNAL */

  // A run with the resampler on leaves the reference's counter behind, so it
  // takes the channel's counter in the next reset
  logic                   resampled_q;

  // RS_ENABLE of the last cycle keeps the checks off at the edge that clears
  // it, because a disable condition is read after its edge. The copy has no
  // reset, so that a hard reset does not clear it together with RS_ENABLE.
  logic                   rs_enable_q;

  always_ff @(posedge clk_i) rs_enable_q <= cfg_i.rs_enable;

  assign filtering = !cfg_i.rs_enable && !rs_enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resampled_q <= 1'b0;
    end else if (!cfg_i.reset && cfg_i.rs_enable) begin
      resampled_q <= 1'b1;
    end else if (cfg_i.reset) begin
      resampled_q <= 1'b0;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fe_next
    assign fe_next[b] = pending_i[b] ? (pending_owner_i == OWNER_FE) : (owner_i[b] == OWNER_FE);
    assign taken[b]   = yield_i && (request_bank_i == BANK_W'(b));
  end

  mbp_dfe_ref u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .count_lo_we_i  (count_lo_we_i),
      .count_hi_we_i  (count_hi_we_i),
      .count_wdata_i  (count_wdata_i),
      .count_sync_i   (resampled_q),
      .count_value_i  (count_i),
      .tvalid_i       (tvalid_i),
      .fe_next_i      (fe_next),
      .taken_i        (taken),
      .pick_i         (1'b1),
      .running_o      (running),
      .holding_o      (holding),
      .in_lost_o      (in_lost),
      .due_o          (due),
      .present_o      (present),
      .present_bank_o (present_bank),
      .out_lost_o     (out_lost),
      .overrun_o      (overrun),
      .count_o        (count),
      .accept_count_o (accept_count),
      .front_o        (front),
      .out_empty_o    (out_empty),
      .watch_present_o(watch_present),
      .watch_waiting_o(watch_waiting),
      .watch_stored_o (watch_stored),
      .watch_lost_o   (watch_lost),
      .watch_index_o  (watch_index),
      .watch_bank_o   (watch_bank),
      .watch_offset_o (watch_offset),
      .watch_age_o    (watch_age)
  );

  // ==========================================================================
  // Input rules
  // ==========================================================================
  logic [OFFSET_W-1:0] seg_mask;

  assign seg_mask = OFFSET_W'((1 << cfg_i.seg_log2) - 1);

  base_on_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cfg_i.reset |-> (cfg_i.base & seg_mask) == '0)
  else $error("dfe: buffer base %0h is not a multiple of the segment length", cfg_i.base);

  dfe_cfg_t cfg_q;
  logic     buffer_held;
  logic     decim_held;

  always_ff @(posedge clk_i) cfg_q <= cfg_i;

  assign buffer_held = (cfg_i.first_bank == cfg_q.first_bank) &&
      (cfg_i.second_bank == cfg_q.second_bank) && (cfg_i.seg_log2 == cfg_q.seg_log2) &&
      (cfg_i.base == cfg_q.base) && (cfg_i.rs_enable == cfg_q.rs_enable);
  assign decim_held = cfg_q.reset || (cfg_i.decim_log2 == cfg_q.decim_log2);

  config_held_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cfg_i.reset |-> buffer_held && decim_held)
  else $error("dfe: buffer, decimation or resampler setting changed out of channel reset");

  // ==========================================================================
  // Antenna input and reset
  // ==========================================================================
  ready_while_running :
  assert property (@(posedge clk_i) tready_i == running)
  else $error("dfe: tready differs from enabled and out of reset");

  logic req_q;

  always_ff @(posedge clk_i) req_q <= rst_ni && req_i;

  trigger_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering)
      running_i == (req_q || (!cfg_i.reset && (cfg_i.enable || holding))))
  else $error("dfe: running report differs from the held samples");

  no_step_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_i && cfg_i.reset))
  else $error("dfe: step presented in channel reset");

  count_reads_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering) count_i == count)
  else $error("dfe: sample counter is not the index of the next output");

  // ==========================================================================
  // Buffer writes
  // ==========================================================================
  one_sample_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i |-> open_i && write_i && (count_step_i == 3'd1))
  else $error("dfe: step is not an opening write of one sample");

  step_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering) req_i == present)
  else $error("dfe: step presented %s its due cycle", req_i ? "outside" : "missing in");

  step_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering) req_i |-> bank_i == present_bank)
  else $error("dfe: step into bank %0d, expected %0d", bank_i, present_bank);

  // A step presented in a hard reset cycle is dropped
  step_into_fe_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && req_i |=> owner_i[$past(
      bank_i
  )] == OWNER_FE)
  else $error("dfe: step entered a bank that FE does not hold");

  stored_on_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_i == $past(rst_ni && req_i))
  else $error("dfe: stored report differs from the step entering its bank");

  watch_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering)
      watch_present |-> bank_i == watch_bank && offset_i == watch_offset)
  else
    $error(
        "dfe: index %0h stored at bank %0d offset %0h, expected bank %0d offset %0h",
        watch_index,
        bank_i,
        offset_i,
        watch_bank,
        watch_offset
    );

  watch_index_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering)
      watch_stored |-> stored_index_i == watch_index)
  else $error("dfe: stored index %0h, expected %0h", stored_index_i, watch_index);

  // ==========================================================================
  // Trigger indices
  // ==========================================================================
  localparam int unsigned INDEX_MSB = SAMPLE_INDEX_W - 1;

  // A store with outputs waiting behind it leaves the guard index where it
  // is, so the guard does not release the interrupt for one cycle
  index_t guard_lead;
  index_t guard_expected;

  assign guard_lead = guard_index_i - next_index_i;
  assign guard_expected = (stored_i && out_empty_i) ? stored_index_i : cfg_i.reset ? count_i : front;

  guard_index_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering) guard_index_i == guard_expected)
  else $error("dfe: guard index %0h, expected %0h", guard_index_i, guard_expected);

  guard_is_next_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_empty_i || (cfg_i.reset && !stored_i) |-> next_index_i == guard_index_i)
  else $error("dfe: guard index %0h differs from next index %0h", guard_index_i, next_index_i);

  next_index_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering)
      watch_waiting && !stored_i |-> next_index_i == watch_index)
  else $error("dfe: next index %0h, expected %0h", next_index_i, watch_index);

  guard_not_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !guard_lead[INDEX_MSB])
  else $error("dfe: guard index %0h before next index %0h", guard_index_i, next_index_i);

  // ==========================================================================
  // Overruns
  // ==========================================================================
  overrun_when_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering) overrun_i == overrun)
  else $error("dfe: overrun %0b, expected %0b", overrun_i, overrun);

  lost_output_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering)
      watch_lost |-> lost_index_i == watch_index)
  else $error("dfe: lost output index %0h, expected %0h", lost_index_i, watch_index);

  lost_input_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !filtering)
      in_lost && !out_lost |-> lost_index_i == accept_count)
  else $error("dfe: lost input index %0h, expected %0h", lost_index_i, accept_count);

endmodule
