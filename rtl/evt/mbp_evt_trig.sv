// ============================================================================
// mbp_evt_trig.sv  Trigger compare, arming and job start
// ============================================================================

module mbp_evt_trig
  import mbp_pkg::*;
  import mbp_evt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_i,

    // Front end
    input logic          [NUM_CHANNELS-1:0] stored_i,
    input sample_index_t [NUM_CHANNELS-1:0] sample_index_i,
    input sample_index_t [NUM_CHANNELS-1:0] next_index_i,
    input sample_index_t [NUM_CHANNELS-1:0] guard_index_i,
    input logic          [NUM_CHANNELS-1:0] running_i,

    // Trigger table
    input sample_index_t [NUM_TRIGGERS-1:0]                trig_index_i,
    input logic          [NUM_TRIGGERS-1:0][CHANNEL_W-1:0] trig_channel_i,
    input logic          [NUM_TRIGGERS-1:0][  ENTRY_W-1:0] trig_entry_i,
    input logic          [     GUARD_W-1:0]                guard_i,

    // Register writes
    input logic                    cfg_write_i,
    input logic [      TRIG_W-1:0] cfg_trig_i,
    input logic                    cfg_arm_i,
    input logic [NUM_TRIGGERS-1:0] missed_clear_i,
    input logic [NUM_TRIGGERS-1:0] late_clear_i,
    input logic [NUM_TRIGGERS-1:0] stale_clear_i,

    // Register state
    output logic [NUM_TRIGGERS-1:0] armed_o,
    output logic [NUM_TRIGGERS-1:0] missed_o,
    output logic [NUM_TRIGGERS-1:0] late_o,
    output logic [NUM_TRIGGERS-1:0] stale_o,
    output logic [      TRIG_W-1:0] job_trig_o,
    output logic [      LATE_W-1:0] job_late_o,

    // Interrupt sources
    output logic irq_miss_o,
    output logic irq_late_o,
    output logic irq_stale_o,

    // Controller
    input  logic               wfi_wait_i,
    output logic               start_o,
    output logic [ITCM_AW-1:0] entry_o,
    output logic               irq_allow_o
);

  localparam int unsigned PAIRS = NUM_TRIGGERS * (NUM_TRIGGERS - 1) / 2;
  localparam int unsigned MSB = SAMPLE_INDEX_W - 1;

  // ==========================================================================
  // Front end capture
  // ==========================================================================
  logic          [NUM_CHANNELS-1:0] stored_q;
  logic          [NUM_CHANNELS-1:0] running_q;
  sample_index_t [NUM_CHANNELS-1:0] sample_q;
  sample_index_t [NUM_CHANNELS-1:0] next_q;
  sample_index_t [NUM_CHANNELS-1:0] guard_index_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stored_q  <= '0;
      running_q <= '0;
    end else begin
      stored_q  <= stored_i;
      running_q <= running_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q      <= sample_index_i;
    next_q        <= next_index_i;
    guard_index_q <= guard_index_i;
  end

  // ==========================================================================
  // Sample compare
  // ==========================================================================
  logic [NUM_TRIGGERS-1:0] cmp_stored_q;
  logic [NUM_TRIGGERS-1:0] cmp_after_q;
  logic [NUM_TRIGGERS-1:0] cmp_exact_q;

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_compare
    sample_index_t sample;
    sample_index_t difference;

    assign sample     = sample_q[trig_channel_i[t]];
    assign difference = index_diff(sample, trig_index_i[t]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cmp_stored_q[t] <= 1'b0;
      end else begin
        cmp_stored_q[t] <= stored_q[trig_channel_i[t]];
      end
    end

    always_ff @(posedge clk_i) begin
      cmp_after_q[t] <= !difference[MSB];
      cmp_exact_q[t] <= sample == trig_index_i[t];
    end
  end

  // ==========================================================================
  // Distances to the next and guard indices
  // ==========================================================================
  // The stale check of an arming write needs only the sign of the distance
  // to the next index, and the interrupt guard the distance to the guard
  // index.
  logic [NUM_TRIGGERS-1:0]              ahead_sign_q;
  logic [NUM_TRIGGERS-1:0]              guard_sign_q;
  logic [NUM_TRIGGERS-1:0]              guard_far_q;
  logic [NUM_TRIGGERS-1:0][GUARD_W-1:0] guard_low_q;
  logic [NUM_TRIGGERS-1:0]              guard_live_q;
  logic [     GUARD_W-1:0]              guard_q;

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_ahead
    sample_index_t distance;
    sample_index_t guard_distance;

    assign distance       = index_diff(trig_index_i[t], next_q[trig_channel_i[t]]);
    assign guard_distance = index_diff(trig_index_i[t], guard_index_q[trig_channel_i[t]]);

    always_ff @(posedge clk_i) begin
      ahead_sign_q[t] <= distance[MSB];
      guard_sign_q[t] <= guard_distance[MSB];
      guard_far_q[t]  <= |guard_distance[MSB-1:GUARD_W];
      guard_low_q[t]  <= guard_distance[GUARD_W-1:0];
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        guard_live_q[t] <= 1'b0;
      end else begin
        guard_live_q[t] <= armed_o[t] && running_q[trig_channel_i[t]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else begin
      guard_q <= guard_i;
    end
  end

  // ==========================================================================
  // Interrupt guard
  // ==========================================================================
  logic [NUM_TRIGGERS-1:0] guard_hold;

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_guard
    assign guard_hold[t] = guard_live_q[t]
        && (guard_sign_q[t] || (!guard_far_q[t] && (guard_low_q[t] <= guard_q)));
  end

  // ==========================================================================
  // Arming and fire decision
  // ==========================================================================
  // A CFG write is applied one cycle late, so the decision for a sample
  // stored in the write cycle, made two cycles later, sees the new state.
  logic                    cfg_pending_q;
  logic [      TRIG_W-1:0] cfg_trig_q;
  logic                    cfg_arm_q;
  logic [NUM_TRIGGERS-1:0] armed_q;
  logic [NUM_TRIGGERS-1:0] arming_q;
  logic [NUM_TRIGGERS-1:0] pending_q;
  logic [NUM_TRIGGERS-1:0] apply;
  logic [NUM_TRIGGERS-1:0] eligible;
  logic [NUM_TRIGGERS-1:0] fire;
  logic [NUM_TRIGGERS-1:0] stale_now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_pending_q <= 1'b0;
      cfg_trig_q    <= '0;
      cfg_arm_q     <= 1'b0;
    end else begin
      cfg_pending_q <= cfg_write_i && !core_rst_i;
      cfg_trig_q    <= cfg_trig_i;
      cfg_arm_q     <= cfg_arm_i;
    end
  end

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_arm
    assign apply[t] = cfg_pending_q && (cfg_trig_q == TRIG_W'(t));

    // A trigger with a start still pending holds its fire until that start
    assign eligible[t] = !pending_q[t] && (armed_q[t] || (arming_q[t] && !ahead_sign_q[t]));
    assign fire[t] = cmp_stored_q[t] && cmp_after_q[t] && eligible[t];
    assign stale_now[t] = arming_q[t] && ahead_sign_q[t];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        armed_q[t]  <= 1'b0;
        arming_q[t] <= 1'b0;
      end else if (core_rst_i) begin
        armed_q[t]  <= 1'b0;
        arming_q[t] <= 1'b0;
      end else if (apply[t]) begin
        armed_q[t]  <= 1'b0;
        arming_q[t] <= cfg_arm_q;
      end else if (arming_q[t]) begin
        armed_q[t]  <= !stale_now[t] && !fire[t];
        arming_q[t] <= 1'b0;
      end else if (fire[t]) begin
        armed_q[t] <= 1'b0;
      end
    end

    assign armed_o[t] = apply[t] ? cfg_arm_q : (armed_q[t] || arming_q[t]);
  end

  // ==========================================================================
  // Pending starts
  // ==========================================================================
  logic [NUM_TRIGGERS-1:0][  DUE_W-1:0] due_q;
  logic [NUM_TRIGGERS-1:0][ LATE_W-1:0] late_count_q;
  logic [NUM_TRIGGERS-1:0][ENTRY_W-1:0] pend_entry_q;
  logic [NUM_TRIGGERS-1:0]              started;

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_pending
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pending_q[t]    <= 1'b0;
        due_q[t]        <= '0;
        late_count_q[t] <= '0;
      end else if (core_rst_i) begin
        pending_q[t]    <= 1'b0;
        due_q[t]        <= '0;
        late_count_q[t] <= '0;
      end else if (fire[t]) begin
        pending_q[t]    <= 1'b1;
        due_q[t]        <= '0;
        late_count_q[t] <= '0;
      end else if (started[t]) begin
        pending_q[t] <= 1'b0;
      end else if (pending_q[t]) begin
        if (due_q[t] != DUE_COUNT) begin
          due_q[t] <= due_q[t] + DUE_W'(1);
        end else if (!(&late_count_q[t])) begin
          late_count_q[t] <= late_count_q[t] + LATE_W'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fire[t]) begin
        pend_entry_q[t] <= trig_entry_i[t];
      end
    end
  end

  // A fired trigger is no longer armed, so it holds the interrupt from its
  // fire to its start pulse, seen two cycles late like the armed bits.
  // Otherwise the interrupt could be taken just before the start.
  logic fired_hold_q;
  logic irq_allow_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fired_hold_q <= 1'b0;
      irq_allow_q  <= 1'b1;
    end else begin
      fired_hold_q <= |(fire | pending_q);
      irq_allow_q  <= !(|guard_hold) && !fired_hold_q;
    end
  end

  assign irq_allow_o = irq_allow_q;

  // ==========================================================================
  // Fire order
  // ==========================================================================
  // Triangular age matrix. Bit (a, b) with a < b is set when a fired before
  // b or in the same cycle, so equal fires go in trigger-number order.
  logic [       PAIRS-1:0]                   order_q;
  logic [NUM_TRIGGERS-1:0][NUM_TRIGGERS-1:0] older;

  for (genvar a = 0; a < NUM_TRIGGERS; a++) begin : g_order_row
    for (genvar b = 0; b < NUM_TRIGGERS; b++) begin : g_order_col
      if (a < b) begin : g_upper
        localparam int unsigned PAIR = a * NUM_TRIGGERS - a * (a + 1) / 2 + b - a - 1;

        always_ff @(posedge clk_i) begin
          if (!rst_ni) begin
            order_q[PAIR] <= 1'b0;
          end else if (fire[b]) begin
            order_q[PAIR] <= 1'b1;
          end else if (fire[a]) begin
            order_q[PAIR] <= 1'b0;
          end
        end

        assign older[a][b] = order_q[PAIR];
      end else if (a > b) begin : g_lower
        localparam int unsigned PAIR = b * NUM_TRIGGERS - b * (b + 1) / 2 + a - b - 1;

        assign older[a][b] = !order_q[PAIR];
      end else begin : g_self
        assign older[a][b] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Start selection
  // ==========================================================================
  // The oldest pending start is picked a cycle ahead and registered, so start
  // is one gate after a flop and the controller's wait flag.
  logic [NUM_TRIGGERS-1:0] available;
  logic [NUM_TRIGGERS-1:0] oldest;
  logic                    head_ready;
  logic [      TRIG_W-1:0] head_trig;
  logic [     ENTRY_W-1:0] head_entry;
  logic                    head_valid_q;
  logic [      TRIG_W-1:0] head_trig_q;
  logic [     ENTRY_W-1:0] head_entry_q;

  assign available = pending_q & ~started;

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_oldest
    logic [NUM_TRIGGERS-1:0] ahead_of_t;

    for (genvar j = 0; j < NUM_TRIGGERS; j++) begin : g_other
      assign ahead_of_t[j] = available[j] && older[j][t];
    end

    assign oldest[t] = available[t] && !(|ahead_of_t);
  end

  always_comb begin
    head_ready = 1'b0;
    head_trig  = '0;
    head_entry = '0;
    for (int t = 0; t < NUM_TRIGGERS; t++) begin
      if (oldest[t]) begin
        head_ready = due_q[t] >= (DUE_COUNT - DUE_W'(1));
        head_trig  = head_trig | TRIG_W'(t);
        head_entry = head_entry | pend_entry_q[t];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_trig_q  <= '0;
      head_entry_q <= '0;
    end else begin
      head_valid_q <= head_ready && !core_rst_i;
      head_trig_q  <= head_trig;
      head_entry_q <= head_entry;
    end
  end

  assign start_o = head_valid_q && wfi_wait_i;
  assign entry_o = {head_entry_q, ENTRY_LSB'(0)};

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_started
    assign started[t] = start_o && (head_trig_q == TRIG_W'(t));
  end

  // ==========================================================================
  // Job record and flags
  // ==========================================================================
  logic [      LATE_W-1:0] lateness;
  logic [      TRIG_W-1:0] job_trig_q;
  logic [      LATE_W-1:0] job_late_q;
  logic [NUM_TRIGGERS-1:0] missed_q;
  logic [NUM_TRIGGERS-1:0] late_q;
  logic [NUM_TRIGGERS-1:0] stale_q;
  logic [NUM_TRIGGERS-1:0] missed_set;
  logic [NUM_TRIGGERS-1:0] late_set;

  assign lateness   = late_count_q[head_trig_q];
  assign missed_set = fire & ~cmp_exact_q;
  assign late_set   = started & {NUM_TRIGGERS{lateness != '0}};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_trig_q <= '0;
      job_late_q <= '0;
    end else if (core_rst_i) begin
      job_trig_q <= '0;
      job_late_q <= '0;
    end else if (start_o) begin
      job_trig_q <= head_trig_q;
      job_late_q <= lateness;
    end
  end

  // A set in the cycle of a clear leaves the bit set
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      missed_q <= '0;
      late_q   <= '0;
      stale_q  <= '0;
    end else if (core_rst_i) begin
      missed_q <= '0;
      late_q   <= '0;
      stale_q  <= '0;
    end else begin
      missed_q <= (missed_q & ~missed_clear_i) | missed_set;
      late_q   <= (late_q & ~late_clear_i) | late_set;
      stale_q  <= (stale_q & ~stale_clear_i) | stale_now;
    end
  end

  assign missed_o    = missed_q;
  assign late_o      = late_q;
  assign stale_o     = stale_q;
  assign job_trig_o  = job_trig_q;
  assign job_late_o  = job_late_q;

  assign irq_miss_o  = |missed_set && !core_rst_i;
  assign irq_late_o  = |late_set && !core_rst_i;
  assign irq_stale_o = |stale_now && !core_rst_i;

endmodule
