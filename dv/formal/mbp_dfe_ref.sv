// ============================================================================
// mbp_dfe_ref.sv  Front-end channel timing and index reference
// ============================================================================

module mbp_dfe_ref
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration and counter preset
    input dfe_cfg_t            cfg_i,
    input logic                count_lo_we_i,
    input logic                count_hi_we_i,
    input logic     [XLEN-1:0] count_wdata_i,

    // Loads the channel's counter in reset after a run that the reference
    // does not follow
    input logic   count_sync_i,
    input index_t count_value_i,

    // Antenna input, owner in effect in the next cycle and the banks that
    // lower-numbered channels step into in this cycle
    input logic                 tvalid_i,
    input logic [NUM_BANKS-1:0] fe_next_i,
    input logic [NUM_BANKS-1:0] taken_i,

    // Starts a watch on the output of the beat taken in this cycle
    input logic pick_i,

    // Expected channel behaviour
    output logic                running_o,
    output logic                holding_o,
    output logic                in_lost_o,
    output logic                due_o,
    output logic                present_o,
    output logic   [BANK_W-1:0] present_bank_o,
    output logic                out_lost_o,
    output logic                overrun_o,
    output index_t              count_o,
    output index_t              accept_count_o,
    output index_t              front_o,
    output logic                out_empty_o,

    // Watched output
    output logic                  watch_present_o,
    output logic                  watch_waiting_o,
    output logic                  watch_stored_o,
    output logic                  watch_lost_o,
    output index_t                watch_index_o,
    output logic   [  BANK_W-1:0] watch_bank_o,
    output logic   [OFFSET_W-1:0] watch_offset_o,
    output logic   [         4:0] watch_age_o
);

  // A completing input taken in cycle u keeps the filter busy until u+5. Its
  // output is presented from u+10, in the last pipeline stage, and enters its
  // bank one cycle later.
  localparam int unsigned READY_STAGE = 9;
  localparam logic [2:0] BUSY_AFTER_TAKE = 3'd5;

  typedef enum logic [2:0] {
    W_IDLE,
    W_INPUT,
    W_FILTER,
    W_OUTPUT,
    W_ENTER,
    W_LOST
  } watch_e;

  // ==========================================================================
  // Input side
  // ==========================================================================
  logic                 clear;
  logic                 beat;
  logic                 in_push;
  logic                 new_completes;
  logic                 take;
  logic                 take_completes;
  logic [          2:0] in_level_q;
  logic [ IN_DEPTH-1:0] in_flags_q;
  logic [          2:0] in_level_pop;
  logic [ IN_DEPTH-1:0] in_flags_pop;
  logic [  PHASE_W-1:0] phase_q;
  logic [  PHASE_W-1:0] phase_mask;
  logic [          2:0] busy_q;
  logic [READY_STAGE:0] pipe_q;

  assign clear          = cfg_i.reset;
  assign running_o      = rst_ni && cfg_i.enable && !clear;
  assign beat           = tvalid_i && running_o;
  assign in_lost_o      = beat && (in_level_q == 3'(IN_DEPTH));
  assign in_push        = beat && !in_lost_o;
  assign phase_mask     = PHASE_W'((1 << cfg_i.decim_log2) - 1);
  assign new_completes  = phase_q == '0;
  assign take           = !clear && (in_level_q != '0) && (busy_q == '0);
  assign take_completes = take && in_flags_q[0];
  assign in_level_pop   = in_level_q - 3'(take);
  assign in_flags_pop   = take ? (in_flags_q >> 1) : in_flags_q;

  // ==========================================================================
  // Counters
  // ==========================================================================
  index_t count_q;
  index_t count_next;
  index_t front_q;
  index_t accept_q;

  always_comb begin
    count_next = count_q + index_t'(take_completes);
    if (clear) begin
      count_next = count_sync_i ? count_value_i : count_q;
      if (count_lo_we_i) count_next[INDEX_LO_W-1:0] = count_wdata_i;
      if (count_hi_we_i) count_next[SAMPLE_INDEX_W-1:INDEX_LO_W] = count_wdata_i[INDEX_HI_W-1:0];
    end
  end

  assign count_o        = count_q;
  assign accept_count_o = accept_q;

  // ==========================================================================
  // Output side
  // ==========================================================================
  logic                 ready;
  logic                 ready_odd;
  logic [          3:0] out_level_q;
  logic [OUT_DEPTH-1:0] out_odd_q;
  logic [          3:0] out_level_pop;
  logic [OUT_DEPTH-1:0] out_odd_pop;
  logic                 head_valid;
  logic                 head_odd;
  logic                 pop;
  logic                 out_push;
  logic                 out_drop;
  logic                 out_lost_q;

  assign ready          = pipe_q[READY_STAGE] && !clear;
  assign ready_odd      = front_q[cfg_i.seg_log2];
  assign out_drop       = ready && (out_level_q == 4'(OUT_DEPTH));
  assign head_valid     = !clear && ((out_level_q != '0) || ready);
  assign head_odd       = (out_level_q != '0) ? out_odd_q[0] : ready_odd;
  assign present_bank_o = head_odd ? cfg_i.second_bank : cfg_i.first_bank;
  assign due_o          = head_valid && fe_next_i[present_bank_o];
  assign present_o      = due_o && !taken_i[present_bank_o];
  assign pop            = present_o && (out_level_q != '0);
  assign out_push       = ready && !out_drop && !(present_o && (out_level_q == '0));
  assign out_level_pop  = out_level_q - 4'(pop);
  assign out_odd_pop    = pop ? (out_odd_q >> 1) : out_odd_q;
  assign out_lost_o     = out_lost_q && !clear;
  assign holding_o      = (in_level_q != '0) || (pipe_q != '0) || (out_level_q != '0);
  assign overrun_o      = out_lost_o || in_lost_o;
  assign front_o        = front_q;
  assign out_empty_o    = out_level_q == '0;

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_level_q  <= '0;
      in_flags_q  <= '0;
      phase_q     <= '0;
      busy_q      <= '0;
      pipe_q      <= '0;
      out_level_q <= '0;
      out_odd_q   <= '0;
      out_lost_q  <= 1'b0;
      count_q     <= '0;
      front_q     <= '0;
      accept_q    <= '0;
    end else if (clear) begin
      in_level_q  <= '0;
      in_flags_q  <= '0;
      phase_q     <= '0;
      busy_q      <= '0;
      pipe_q      <= '0;
      out_level_q <= '0;
      out_odd_q   <= '0;
      out_lost_q  <= 1'b0;
      count_q     <= count_next;
      front_q     <= count_next;
      accept_q    <= count_next;
    end else begin
      in_level_q <= in_level_pop + 3'(in_push);
      in_flags_q <= in_flags_pop;
      if (in_push) begin
        in_flags_q[in_level_pop[1:0]] <= new_completes;
        phase_q <= (phase_q + 1'b1) & phase_mask;
        accept_q <= accept_q + index_t'(new_completes);
      end

      if (take_completes) begin
        busy_q <= BUSY_AFTER_TAKE;
      end else if (busy_q != '0) begin
        busy_q <= busy_q - 1'b1;
      end
      pipe_q <= {pipe_q[READY_STAGE-1:0], take_completes};

      out_level_q <= out_level_pop + 4'(out_push);
      out_odd_q <= out_odd_pop;
      if (out_push) begin
        out_odd_q[out_level_pop[2:0]] <= ready_odd;
      end
      out_lost_q <= out_drop;
      count_q    <= count_next;
      front_q    <= front_q + index_t'(ready);
    end
  end

  // ==========================================================================
  // Watched output
  // ==========================================================================
  watch_e                watch_q;
  logic   [         3:0] watch_pos_q;
  logic   [         3:0] watch_stage_q;
  index_t                watch_index_q;
  logic   [         4:0] watch_age_q;
  logic                  watch_ready;
  logic                  watch_at_head;
  logic   [OFFSET_W-1:0] seg_mask;

  assign watch_ready = (watch_q == W_FILTER) && (watch_stage_q == 4'(READY_STAGE)) && ready;
  assign watch_at_head = (watch_q == W_OUTPUT) && (watch_pos_q == '0);
  assign watch_present_o = present_o && (watch_at_head || (watch_ready && (out_level_q == '0)));
  assign watch_waiting_o = watch_at_head && !clear;
  assign watch_stored_o = watch_q == W_ENTER;
  assign watch_lost_o = (watch_q == W_LOST) && !clear;

  assign seg_mask = OFFSET_W'((1 << cfg_i.seg_log2) - 1);
  assign watch_index_o = watch_index_q;
  assign watch_bank_o = watch_index_q[cfg_i.seg_log2] ? cfg_i.second_bank : cfg_i.first_bank;
  assign watch_offset_o = cfg_i.base + (watch_index_q[OFFSET_W-1:0] & seg_mask);
  assign watch_age_o = watch_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q       <= W_IDLE;
      watch_pos_q   <= '0;
      watch_stage_q <= '0;
      watch_age_q   <= '0;
    end else begin
      if (watch_age_q != '1) watch_age_q <= watch_age_q + 1'b1;
      unique case (watch_q)
        W_IDLE: begin
          if (pick_i && in_push && new_completes && !clear) begin
            watch_q     <= W_INPUT;
            watch_pos_q <= 4'(in_level_pop);
            watch_age_q <= '0;
          end
        end
        W_INPUT: begin
          if (clear) begin
            watch_q <= W_IDLE;
          end else if (take && (watch_pos_q == '0)) begin
            watch_q       <= W_FILTER;
            watch_stage_q <= '0;
            watch_index_q <= count_q;
          end else if (take) begin
            watch_pos_q <= watch_pos_q - 1'b1;
          end
        end
        W_FILTER: begin
          if (clear) begin
            watch_q <= W_IDLE;
          end else if (watch_ready) begin
            if (out_drop) begin
              watch_q <= W_LOST;
            end else if (watch_present_o) begin
              watch_q <= W_ENTER;
            end else begin
              watch_q     <= W_OUTPUT;
              watch_pos_q <= out_level_pop;
            end
          end else begin
            watch_stage_q <= watch_stage_q + 1'b1;
          end
        end
        W_OUTPUT: begin
          if (clear) begin
            watch_q <= W_IDLE;
          end else if (watch_present_o) begin
            watch_q <= W_ENTER;
          end else if (pop) begin
            watch_pos_q <= watch_pos_q - 1'b1;
          end
        end
        default: begin
          watch_q <= W_IDLE;
        end
      endcase
    end
  end

endmodule
