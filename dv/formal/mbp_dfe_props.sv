// ============================================================================
// mbp_dfe_props.sv  Front-end channel store proof properties
// ============================================================================

module mbp_dfe_props
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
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

    // Ownership in effect, and the banks that lower-numbered channels step
    // into in this cycle
    input owner_e [NUM_BANKS-1:0] owner_i,
    input logic   [NUM_BANKS-1:0] pending_i,
    input owner_e                 pending_owner_i,
    input logic   [NUM_BANKS-1:0] taken_i,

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

    // Free choice of the watched output
    input logic pick_i,

    // Channel state named by the induction lemmas
    input logic   [                 2:0] in_level_i,
    input logic   [                 1:0] in_read_i,
    input logic   [                 1:0] in_write_i,
    input logic   [ $bits(dfe_in_t)-1:0] in_entries_i    [ IN_DEPTH],
    input logic   [         PHASE_W-1:0] phase_i,
    input index_t                        accept_i,
    input index_t                        front_i,
    input logic   [          SLOT_W-1:0] slot_i,
    input logic                          a_active_i,
    input logic                          a_last_i,
    input logic                          b_last_i,
    input logic                          c_last_i,
    input logic                          d_last_i,
    input logic                          e_valid_i,
    input logic   [                 3:0] out_level_i,
    input logic   [                 2:0] out_read_i,
    input logic   [                 2:0] out_write_i,
    input logic   [$bits(dfe_out_t)-1:0] out_entries_i   [OUT_DEPTH],
    input logic                          out_empty_i,
    input logic                          out_full_i,
    input logic   [       NUM_BANKS-1:0] out_head_bank_i,
    input logic                          out_lost_i,
    input index_t                        out_lost_index_i
);

  // ==========================================================================
  // Reset and input rules
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // The resampler is held off, and its outputs are free in the proof
  always_comb begin
    resampler_off : assume (!cfg_i.rs_enable);
  end

  // The buffer and decimation settings are written only in channel reset, and
  // the base is a multiple of the segment length. The write that ends the
  // reset also sets the decimation.
  dfe_cfg_t                cfg_q;
  logic     [OFFSET_W-1:0] seg_mask;

  always_ff @(posedge clk_i) cfg_q <= cfg_i;

  assign seg_mask = OFFSET_W'((1 << cfg_i.seg_log2) - 1);

  always_comb begin
    if (!init_q && !cfg_i.reset) begin
      base_on_segment : assume ((cfg_i.base & seg_mask) == '0);
      assume (cfg_i.first_bank == cfg_q.first_bank);
      assume (cfg_i.second_bank == cfg_q.second_bank);
      assume (cfg_i.seg_log2 == cfg_q.seg_log2);
      assume (cfg_i.base == cfg_q.base);
      if (!cfg_q.reset) assume (cfg_i.decim_log2 == cfg_q.decim_log2);
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic   [NUM_BANKS-1:0] fe_next;
  logic                   running;
  logic                   holding;
  logic                   in_lost;
  logic                   due;
  logic                   present;
  logic   [   BANK_W-1:0] present_bank;
  logic                   out_lost;
  logic                   overrun;
  index_t                 count;
  index_t                 accept_count;
  index_t                 front;
  logic                   out_empty;
  logic                   watch_present;
  logic                   watch_waiting;
  logic                   watch_stored;
  logic                   watch_lost;
  index_t                 watch_index;
  logic   [   BANK_W-1:0] watch_bank;
  logic   [ OFFSET_W-1:0] watch_offset;
  logic   [          4:0] watch_age;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fe_next
    assign fe_next[b] = pending_i[b] ? (pending_owner_i == OWNER_FE) : (owner_i[b] == OWNER_FE);
  end

  mbp_dfe_ref u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .count_lo_we_i  (count_lo_we_i),
      .count_hi_we_i  (count_hi_we_i),
      .count_wdata_i  (count_wdata_i),
      .count_sync_i   (1'b0),
      .count_value_i  (count_i),
      .tvalid_i       (tvalid_i),
      .fe_next_i      (fe_next),
      .taken_i        (taken_i),
      .pick_i         (pick_i),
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

  // Step of the previous cycle, which enters its bank in this one. The hard
  // reset also clears the crossbar's entry stage.
  logic              req_q;
  logic [BANK_W-1:0] bank_q;

  always_ff @(posedge clk_i) begin
    req_q  <= rst_ni && req_i;
    bank_q <= bank_i;
  end

  // Watch states in the reference's encoding
  localparam logic [2:0] WATCH_INPUT = 3'd1;
  localparam logic [2:0] WATCH_FILTER = 3'd2;
  localparam logic [2:0] WATCH_OUTPUT = 3'd3;
  localparam logic [2:0] WATCH_ENTER = 3'd4;
  localparam logic [2:0] WATCH_LOST = 3'd5;

  // ==========================================================================
  // Antenna input and reset
  // ==========================================================================
  always_comb begin
    ready_while_running : assert (tready_i == running);
    if (!init_q) begin
      trigger_running :
      assert (running_i == (req_q || (!cfg_i.reset && (cfg_i.enable || holding))));
      no_step_in_reset : assert (!(req_i && cfg_i.reset));
      count_reads_next : assert (count_i == count);
    end
  end

  // ==========================================================================
  // Buffer writes
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      one_sample_write : assert (!req_i || (open_i && write_i && (count_step_i == 3'd1)));
      step_when_due : assert (req_i == present);
      step_bank : assert (!req_i || (bank_i == present_bank));
      step_into_fe_bank : assert (!req_q || (owner_i[bank_q] == OWNER_FE));
      stored_on_entry : assert (stored_i == req_q);
      watch_address :
      assert (!watch_present || ((bank_i == watch_bank) && (offset_i == watch_offset)));
      watch_index_stored : assert (!watch_stored || (stored_index_i == watch_index));
    end
  end

  // ==========================================================================
  // Shared banks
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      one_store_per_bank : assert (!(req_i && taken_i[bank_i]));
      lower_channel_first : assert (!(due && !req_i) || taken_i[present_bank]);
    end
  end

  // ==========================================================================
  // Trigger indices
  // ==========================================================================
  localparam int unsigned INDEX_MSB = SAMPLE_INDEX_W - 1;

  // A store with outputs waiting behind it leaves the guard index where it
  // is, so the guard does not release the interrupt for one cycle
  index_t guard_lead;
  index_t guard_expected;

  assign guard_lead     = guard_index_i - next_index_i;
  assign guard_expected = (stored_i && out_empty) ? stored_index_i : cfg_i.reset ? count_i : front;

  always_comb begin
    if (!init_q) begin
      guard_index_value : assert (guard_index_i == guard_expected);
      guard_is_next_when_empty :
      assert (!(out_empty || (cfg_i.reset && !stored_i)) || (next_index_i == guard_index_i));
      next_index_waiting : assert (!watch_waiting || stored_i || (next_index_i == watch_index));
      guard_not_before_next :
      assert (!(((watch_waiting && !stored_i) || watch_stored) && !cfg_i.reset) ||
              !guard_lead[INDEX_MSB]);
    end
  end

  // An output that waits while 2^47 later outputs arrive would put the guard
  // index before the next index. Only outputs lost behind it can arrive that
  // long, so such traces are left out.
  index_t watch_lead;

  assign watch_lead = u_ref.front_q - u_ref.watch_index_q;

  always_comb begin
    if (!init_q && (3'(u_ref.watch_q) == WATCH_OUTPUT) && u_ref.ready) begin
      watch_lead_bound : assume (watch_lead != {1'b0, {INDEX_MSB{1'b1}}});
    end
  end

  // ==========================================================================
  // Overruns
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      overrun_when_lost : assert (overrun_i == overrun);
      lost_output_index : assert (!watch_lost || (lost_index_i == watch_index));
      lost_input_index : assert (!(in_lost && !out_lost) || (lost_index_i == accept_count));
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

  // These relate the reference to the channel's queues, filter control and
  // counters. They are proof aids and are not checked in simulation.
  localparam int unsigned READY_STAGE = 9;

  logic [1:0] in_flight;
  logic [1:0] ahead_of_watch;

  always_comb begin
    in_flight      = '0;
    ahead_of_watch = '0;
    for (int i = 0; i <= READY_STAGE; i++) begin
      in_flight = in_flight + 2'(u_ref.pipe_q[i]);
      if (i > int'(u_ref.watch_stage_q)) ahead_of_watch = ahead_of_watch + 2'(u_ref.pipe_q[i]);
    end
  end

  always_comb begin
    if (!init_q) begin
      // Input queue and decimation phase
      lemma_in_level : assert ((in_level_i == u_ref.in_level_q) && (in_level_i <= 3'(IN_DEPTH)));
      lemma_in_write : assert (in_write_i == 2'(in_read_i + in_level_i[1:0]));
      lemma_phase : assert (phase_i == u_ref.phase_q);

      // Counters
      lemma_accept : assert (accept_i == u_ref.accept_q);
      lemma_front : assert (front_i == u_ref.front_q);
      lemma_in_flight : assert (u_ref.count_q == u_ref.front_q + index_t'(in_flight));

      // Filter control against the reference's busy count and pipeline
      lemma_busy_max : assert (u_ref.busy_q <= 3'd5);
      lemma_slot :
      assert (slot_i == ((u_ref.busy_q == '0) ? SLOT_W'(0) : SLOT_W'(3'd6 - u_ref.busy_q)));
      lemma_a_last : assert (a_last_i == u_ref.pipe_q[5]);
      lemma_a_active : assert (a_active_i == (u_ref.pipe_q[5:0] != '0));
      lemma_b_last : assert (b_last_i == u_ref.pipe_q[6]);
      lemma_c_last : assert (c_last_i == u_ref.pipe_q[7]);
      lemma_d_last : assert (d_last_i == u_ref.pipe_q[8]);
      lemma_e_valid : assert (e_valid_i == u_ref.pipe_q[9]);

      // Output queue
      lemma_out_level :
      assert ((out_level_i == u_ref.out_level_q) && (out_level_i <= 4'(OUT_DEPTH)));
      lemma_out_write : assert (out_write_i == 3'(out_read_i + out_level_i[2:0]));
      lemma_out_empty : assert (out_empty_i == (out_level_i == '0));
      lemma_out_full : assert (out_full_i == (out_level_i == 4'(OUT_DEPTH)));
      lemma_out_lost : assert (out_lost_i == u_ref.out_lost_q);

      // Watched output
      lemma_watch_state : assert (3'(u_ref.watch_q) <= WATCH_LOST);
      if (3'(u_ref.watch_q) == WATCH_INPUT) begin
        lemma_watch_input :
        assert ((u_ref.watch_pos_q < 4'(u_ref.in_level_q)) && u_ref.in_flags_q[u_ref.watch_pos_q[1:0]]);
      end
      if (3'(u_ref.watch_q) == WATCH_FILTER) begin
        lemma_watch_stage :
        assert ((u_ref.watch_stage_q <= 4'(READY_STAGE)) && u_ref.pipe_q[u_ref.watch_stage_q]);
        lemma_watch_filter :
        assert (u_ref.watch_index_q == u_ref.front_q + index_t'(ahead_of_watch));
      end
      if (3'(u_ref.watch_q) == WATCH_OUTPUT) begin
        lemma_watch_output : assert (u_ref.watch_pos_q < u_ref.out_level_q);
      end
      if ((3'(u_ref.watch_q) == WATCH_OUTPUT) || (3'(u_ref.watch_q) == WATCH_ENTER)) begin
        lemma_watch_lead : assert (!watch_lead[INDEX_MSB]);
      end
      if (3'(u_ref.watch_q) == WATCH_ENTER) begin
        lemma_watch_enter : assert (stored_index_i == u_ref.watch_index_q);
      end
      if (3'(u_ref.watch_q) == WATCH_LOST) begin
        lemma_watch_lost : assert (out_lost_i && (out_lost_index_i == u_ref.watch_index_q));
      end
    end
  end

  // Queue entries, one block for each storage slot
  for (genvar slot = 0; slot < IN_DEPTH; slot++) begin : g_in_lemma
    dfe_in_t       entry;
    logic    [1:0] position;

    assign entry    = dfe_in_t'(in_entries_i[slot]);
    assign position = 2'(2'(slot) - in_read_i);

    always_comb begin
      if (!init_q && (3'(position) < in_level_i)) begin
        lemma_in_flags : assert (entry.completes == u_ref.in_flags_q[position]);
      end
    end
  end

  for (genvar k = 0; k < 5; k++) begin : g_busy_lemma
    always_comb begin
      if (!init_q) begin
        lemma_busy_pipe : assert (u_ref.pipe_q[k] == (u_ref.busy_q == 3'(5 - k)));
      end
    end
  end

  // A completing input keeps the filter for 6 cycles
  for (genvar i = 0; i < READY_STAGE; i++) begin : g_spacing_lemma
    localparam int unsigned SPAN = (i + 6 > READY_STAGE) ? READY_STAGE - i : 5;

    always_comb begin
      if (!init_q) begin
        lemma_pipe_spacing : assert (!(u_ref.pipe_q[i] && |u_ref.pipe_q[i+1+:SPAN]));
      end
    end
  end

  // The output FIFO keeps the bank of its oldest entry one-hot in flops
  dfe_out_t                 out_head;
  logic     [NUM_BANKS-1:0] out_head_bank;

  assign out_head = dfe_out_t'(out_entries_i[out_read_i]);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      out_head_bank[b] = out_head.bank == BANK_W'(b);
    end
  end

  always_comb begin
    if (!init_q && (out_level_i != '0)) begin
      lemma_out_head_bank : assert (out_head_bank_i == out_head_bank);
    end
  end

  for (genvar slot = 0; slot < OUT_DEPTH; slot++) begin : g_out_lemma
    dfe_out_t       entry;
    logic     [2:0] position;
    logic           odd;

    assign entry    = dfe_out_t'(out_entries_i[slot]);
    assign position = 3'(3'(slot) - out_read_i);
    assign odd      = entry.index[cfg_i.seg_log2];

    always_comb begin
      if (!init_q && (4'(position) < out_level_i)) begin
        if (!cfg_i.reset) begin
          lemma_out_odd : assert (odd == u_ref.out_odd_q[position]);
          lemma_out_bank : assert (entry.bank == (odd ? cfg_i.second_bank : cfg_i.first_bank));
          lemma_out_offset :
          assert (((entry.offset & seg_mask) == (entry.index[OFFSET_W-1:0] & seg_mask)) &&
                  ((entry.offset & ~seg_mask) == cfg_i.base));
        end
        if ((3'(u_ref.watch_q) == WATCH_OUTPUT) && (u_ref.watch_pos_q[2:0] == position)) begin
          lemma_watch_entry : assert (entry.index == u_ref.watch_index_q);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      stored_after_twelve : cover (watch_stored && (watch_age == 5'd12));
      stored_decim_two : cover (watch_stored && (cfg_i.decim_log2 == 2'd1));
      stored_second_segment :
      cover (watch_stored && (watch_bank == cfg_i.second_bank) &&
             (cfg_i.second_bank != cfg_i.first_bank));
      stored_after_wait : cover (watch_stored && (watch_age > 5'd20));
      stored_in_reset : cover (stored_i && cfg_i.reset);
      input_lost : cover (in_lost);
      guard_ahead_of_next : cover (watch_waiting && (guard_lead != '0));
    end
  end

  // An output is lost only after 8 outputs queued, about 60 cycles from
  // reset, so these deep cases are shown on channel 1 alone to keep the cover
  // run short. Both channels share every assumption.
  if (CHANNEL > 0) begin : g_lower_cover
    logic waited_q;

    always_ff @(posedge clk_i) waited_q <= due && !present;

    always_comb begin
      if (!init_q) begin
        wait_for_lower : cover (due && !present);
        stored_after_lower : cover (watch_present && waited_q);
        output_lost : cover (watch_lost);
        both_lost : cover (in_lost && out_lost);
      end
    end
  end

endmodule
