// ============================================================================
// mbp_dfe_chan.sv  Front-end channel: FIFOs, filter, counter, buffer writer
// ============================================================================

module mbp_dfe_chan
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration and counter preset
    input  dfe_cfg_t             cfg_i,
    input  coef_set_t            coefs_i,
    input  logic                 count_lo_we_i,
    input  logic                 count_hi_we_i,
    input  logic      [XLEN-1:0] count_wdata_i,
    output index_t               count_o,

    // Antenna input
    input  logic [SAMPLE_W-1:0] tdata_i,
    input  logic                tvalid_i,
    output logic                tready_o,

    // Buffer writes
    mbp_own_if.user  own,
    mbp_bank_if.port port,

    // Store order on a shared bank: the candidate bank is one-hot, zero
    // without an output, and yield_i is set when a lower channel has an
    // output for the same bank
    output logic                 request_o,
    output logic [   BANK_W-1:0] request_bank_o,
    output logic [NUM_BANKS-1:0] candidate_bank_o,
    input  logic                 yield_i,

    // Trigger unit
    output logic   stored_o,
    output index_t stored_index_o,
    output index_t next_index_o,
    output index_t guard_index_o,
    output logic   running_o,

    // Overruns
    output logic   overrun_o,
    output index_t lost_index_o,

    // Resampler time
    output logic [RS_WORD_W-1:0] time_int_o,
    output logic [RS_WORD_W-1:0] time_frac_o
);

  localparam logic [STRIDE_W-1:0] UNIT_STRIDE = STRIDE_W'(1);
  localparam logic [2:0] ONE_SAMPLE = 3'd1;

  logic clear;

  assign clear    = cfg_i.reset;
  assign tready_o = rst_ni && cfg_i.enable && !clear;

  // ==========================================================================
  // Input FIFO
  // ==========================================================================
  logic                  beat;
  logic                  in_push;
  logic                  in_pop;
  logic                  in_empty;
  logic                  in_full;
  dfe_in_t               in_entry;
  dfe_in_t               in_head;
  logic                  in_lost;
  logic    [PHASE_W-1:0] phase_q;
  logic    [PHASE_W-1:0] phase_mask;
  index_t                accept_count_q;
  index_t                count_next;

  assign beat               = tvalid_i && tready_o;
  assign in_push            = beat && !in_full;
  assign in_lost            = beat && in_full;
  assign phase_mask         = PHASE_W'((1 << cfg_i.decim_log2) - 1);

  assign in_entry.completes = phase_q == '0;
  assign in_entry.data      = tdata_i;

  mbp_dma_fifo #(
      .WIDTH($bits(dfe_in_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear),
      .push_i (in_push),
      .data_i (in_entry),
      .pop_i  (in_pop),
      .data_o (in_head),
      .empty_o(in_empty),
      .full_o (in_full)
  );

  // Decimation phase and output count of the accepted inputs. A lost beat is
  // charged to the first output completed after it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q        <= '0;
      accept_count_q <= '0;
    end else if (clear) begin
      phase_q        <= '0;
      accept_count_q <= count_next;
    end else if (in_push) begin
      phase_q <= (phase_q + 1'b1) & phase_mask;
      if (in_entry.completes) begin
        accept_count_q <= accept_count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Filter
  // ==========================================================================
  logic                  fir_busy;
  logic                  fir_pending;
  logic                  fir_start;
  logic                  fir_valid;
  logic   [SAMPLE_W-1:0] fir_result;
  index_t                count_q;

  assign in_pop    = !clear && !in_empty && !fir_busy;
  assign fir_start = in_pop && in_head.completes;

  mbp_dfe_fir u_fir (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear),
      .shift_i  (in_pop),
      .start_i  (fir_start),
      .sample_i (in_head.data),
      .taps_i   (cfg_i.taps),
      .coefs_i  (coefs_i),
      .busy_o   (fir_busy),
      .pending_o(fir_pending),
      .valid_o  (fir_valid),
      .result_o (fir_result)
  );

  // ==========================================================================
  // Resampler
  // ==========================================================================
  logic                 rs_start;
  logic                 rs_busy;
  logic                 rs_valid;
  logic [ SAMPLE_W-1:0] rs_result;
  logic [RS_WORD_W-1:0] rs_time_int;
  logic [RS_WORD_W-1:0] rs_time_frac;
  logic                 output_start;
  logic                 arrive;
  logic [ SAMPLE_W-1:0] arrive_data;
  logic                 rs_holding;

  mbp_dfe_resamp u_resamp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .enable_i   (cfg_i.rs_enable),
      .step_i     (cfg_i.rs_step),
      .tau0_i     (cfg_i.rs_tau0),
      .in_valid_i (fir_valid),
      .in_data_i  (fir_result),
      .start_o    (rs_start),
      .busy_o     (rs_busy),
      .out_valid_o(rs_valid),
      .out_data_o (rs_result),
      .time_int_o (rs_time_int),
      .time_frac_o(rs_time_frac)
  );

  // The channel's outputs are the filter's while the resampler is off
  assign output_start = cfg_i.rs_enable ? rs_start : fir_start;
  assign arrive       = cfg_i.rs_enable ? rs_valid : fir_valid;
  assign arrive_data  = cfg_i.rs_enable ? rs_result : fir_result;
  assign rs_holding   = cfg_i.rs_enable && rs_busy;

  // Sample counter, the index of the next output that has not started. The
  // other counters follow its next value in reset, so a preset written in
  // the last cycle of the reset still counts.
  always_comb begin
    count_next = count_q;
    if (clear) begin
      if (count_lo_we_i) begin
        count_next[INDEX_LO_W-1:0] = count_wdata_i;
      end
      if (count_hi_we_i) begin
        count_next[SAMPLE_INDEX_W-1:INDEX_LO_W] = count_wdata_i[INDEX_HI_W-1:0];
      end
    end else if (output_start) begin
      count_next = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  assign count_o = count_q;

  // ==========================================================================
  // Buffer address of the arriving output
  // ==========================================================================

  // front_q is the index of the oldest output being computed, and of the
  // next one to be computed when none is
  index_t                  front_q;
  dfe_out_t                arrival;
  logic     [OFFSET_W-1:0] seg_mask;
  logic     [2**SEG_W-1:0] front_low;
  logic                    arrival_second;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      front_q <= '0;
    end else if (clear) begin
      front_q <= count_next;
    end else if (arrive) begin
      front_q <= front_q + 1'b1;
    end
  end

  assign seg_mask       = OFFSET_W'((1 << cfg_i.seg_log2) - 1);
  assign front_low      = front_q[2**SEG_W-1:0];
  assign arrival_second = front_low[cfg_i.seg_log2];

  always_comb begin
    arrival.index  = front_q;
    arrival.bank   = arrival_second ? cfg_i.second_bank : cfg_i.first_bank;
    arrival.offset = cfg_i.base + (front_q[OFFSET_W-1:0] & seg_mask);
    arrival.data   = arrive_data;
  end

  // ==========================================================================
  // Output FIFO and buffer writer
  // ==========================================================================

  // A step is presented only when FE holds the bank in the entry cycle, which
  // is the next one, so a change in flight is taken into account. A channel
  // yields to any lower-numbered one that asks for the same bank. The store
  // decision works on one-hot banks, with the head's bank kept in flops by
  // the output FIFO, so it waits neither for the FIFO level nor for the
  // candidate's fields.
  logic                 out_write;
  logic                 out_push;
  logic                 out_pop;
  logic                 out_empty;
  logic                 out_full;
  dfe_out_t             out_head;
  logic [NUM_BANKS-1:0] out_head_bank;
  logic [NUM_BANKS-1:0] arrival_bank;
  logic [NUM_BANKS-1:0] fe_banks;
  logic [NUM_BANKS-1:0] candidate_bank;
  dfe_out_t             candidate;
  logic                 candidate_valid;
  logic                 fe_holds;
  logic                 request;
  logic                 present;
  logic                 out_lost;

  // The arriving output's ownership is looked up for both banks of the
  // buffer and its segment picks one last, because the segment select is
  // the slowest input
  logic [NUM_BANKS-1:0] first_bank;
  logic [NUM_BANKS-1:0] second_bank;
  logic                 arrival_holds;
  logic                 head_holds;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      first_bank[b]  = cfg_i.first_bank == BANK_W'(b);
      second_bank[b] = cfg_i.second_bank == BANK_W'(b);
      fe_banks[b]    = own.pending[b] ? (own.pending_owner == OWNER_FE)
                                      : (own.owner[b] == OWNER_FE);
    end
  end

  assign arrival_bank  = arrival_second ? second_bank : first_bank;
  assign arrival_holds  = arrival_second ? |(second_bank & fe_banks) : |(first_bank & fe_banks);
  assign head_holds    = |(out_head_bank & fe_banks);

  // Nothing leaves the channel from the first cycle of a reset, although the
  // FIFOs and the filter are only emptied at its end
  assign out_lost        = !clear && arrive && out_full;
  assign candidate       = out_empty ? arrival : out_head;
  assign candidate_bank  = out_empty ? arrival_bank : out_head_bank;
  assign candidate_valid = !clear && (!out_empty || arrive);
  assign fe_holds        = out_empty ? arrival_holds : head_holds;
  assign request         = candidate_valid && fe_holds;
  assign present         = request && !yield_i;
  assign out_pop         = present && !out_empty;
  assign out_write       = arrive;
  assign out_push        = !clear && arrive && !out_full && !(present && out_empty);

  mbp_dfe_out_fifo u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear),
      .write_i(out_write),
      .push_i (out_push),
      .data_i (arrival),
      .bank_i (arrival_bank),
      .pop_i  (out_pop),
      .data_o (out_head),
      .bank_o (out_head_bank),
      .empty_o(out_empty),
      .full_o (out_full)
  );

  always_comb begin
    port.req         = present;
    port.open        = 1'b1;
    port.write       = 1'b1;
    port.bank        = candidate.bank;
    port.desc        = '0;
    port.desc.offset = candidate.offset;
    port.desc.stride = UNIT_STRIDE;
    port.desc.mode   = AMODE_LINEAR;
    port.count       = ONE_SAMPLE;
    port.wdata       = '0;
    port.wdata[0]    = candidate.data;
  end

  assign request_o        = request;
  assign request_bank_o   = candidate.bank;
  assign candidate_bank_o = candidate_valid ? candidate_bank : '0;

  // ==========================================================================
  // Trigger reports
  // ==========================================================================
  logic   stored_q;
  index_t stored_index_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stored_q <= 1'b0;
    end else begin
      stored_q <= present;
    end
  end

  always_ff @(posedge clk_i) begin
    if (present) begin
      stored_index_q <= candidate.index;
    end
  end

  assign stored_o = stored_q;
  assign stored_index_o = stored_index_q;
  assign next_index_o   = stored_q ? stored_index_q
                        : clear ? count_q
                        : out_empty ? front_q
                        : out_head.index;

  // Outputs waiting in the FIFO count as passed, also in a store cycle, so
  // the guard index never steps back while a backlog drains
  assign guard_index_o = (stored_q && out_empty) ? stored_index_q : clear ? count_q : front_q;

  // A disabled channel still stores what it holds, and those stores can fire
  // triggers, so it counts as running for the interrupt guard until its last
  // store. The store in the first cycle of a reset counts as well.
  logic holding;

  assign holding   = !in_empty || fir_pending || rs_holding || !out_empty;
  assign running_o = stored_q || (!clear && (cfg_i.enable || holding));

  // ==========================================================================
  // Overruns
  // ==========================================================================

  // An output is ready one cycle after it arrives here, so its loss is
  // reported then. It is older than any input lost in the same cycle.
  logic   out_lost_q;
  index_t out_lost_index_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      out_lost_q <= 1'b0;
    end else begin
      out_lost_q <= out_lost;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_lost) begin
      out_lost_index_q <= front_q;
    end
  end

  assign overrun_o = (out_lost_q && !clear) || in_lost;
  // A lost beat is charged to the next output that the filter completes, or,
  // with the resampler on, to the first output that starts after its cycle
  assign lost_index_o = out_lost_q ? out_lost_index_q
                      : cfg_i.rs_enable ? count_next
                      : accept_count_q;

  // ==========================================================================
  // Resampler time
  // ==========================================================================

  // The resampler itself reads 0 and tau0 while it is off or in reset
  assign time_int_o = rs_time_int;
  assign time_frac_o = rs_time_frac;

endmodule
