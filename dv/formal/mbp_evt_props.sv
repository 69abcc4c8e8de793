// ============================================================================
// mbp_evt_props.sv  Job start proof properties
// ============================================================================

module mbp_evt_props
  import mbp_pkg::*;
  import mbp_evt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_i,

    input logic                    wfi_wait_i,
    input logic                    start_i,
    input logic [NUM_TRIGGERS-1:0] fire_i,
    input logic [NUM_TRIGGERS-1:0] started_i,

    // Interrupt guard
    input sample_index_t [NUM_CHANNELS-1:0]                guard_index_i,
    input logic          [NUM_CHANNELS-1:0]                running_i,
    input sample_index_t [NUM_TRIGGERS-1:0]                trig_index_i,
    input logic          [NUM_TRIGGERS-1:0][CHANNEL_W-1:0] trig_channel_i,
    input logic          [NUM_TRIGGERS-1:0]                armed_i,
    input logic          [     GUARD_W-1:0]                guard_i,
    input logic                                            irq_allow_i,
    input logic          [      TRIG_W-1:0]                watch_i,

    // Start queue state named by the induction lemmas
    input logic [NUM_TRIGGERS-1:0] pending_i,
    input logic                    head_valid_i,
    input logic [      TRIG_W-1:0] head_trig_i
);

  // ==========================================================================
  // Reset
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

  // ==========================================================================
  // Fires not yet started
  // ==========================================================================
  logic [NUM_TRIGGERS-1:0] open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || core_rst_i) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q & ~started_i) | fire_i;
    end
  end

  // ==========================================================================
  // Job start
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      start_while_waiting : assert (!start_i || wfi_wait_i);
      one_start_per_cycle : assert ((started_i & (started_i - 1'b1)) == '0);
      start_names_trigger : assert (start_i == (|started_i));
      start_after_fire : assert ((started_i & ~open_q) == '0);
    end
  end

  // ==========================================================================
  // Interrupt guard
  // ==========================================================================

  // The watched trigger is any one, fixed for the trace. The guard of cycle c
  // sees the guard indices and running states of c-3 and the trigger table,
  // EVT_ARMED and EVT_GUARD of c-2.
  localparam int unsigned INDEX_MSB = SAMPLE_INDEX_W - 1;

  logic          [      TRIG_W-1:0] watch_q;
  sample_index_t [NUM_CHANNELS-1:0] guard_index_q;
  logic          [NUM_CHANNELS-1:0] running_q;
  logic          [   CHANNEL_W-1:0] channel;
  sample_index_t                    lead;
  logic                             far_ahead;
  logic                             hold;
  logic                             hold_q;
  logic                             hold_due_q;

  always_ff @(posedge clk_i) begin
    watch_q       <= watch_i;
    guard_index_q <= guard_index_i;
  end

  always_comb begin
    if (!init_q) begin
      watch_fixed : assume (watch_i == watch_q);
    end
  end

  assign channel   = trig_channel_i[watch_i];
  assign lead      = trig_index_i[watch_i] - guard_index_q[channel];
  assign far_ahead = !lead[INDEX_MSB] && (lead > sample_index_t'(guard_i));
  assign hold      = armed_i[watch_i] && running_q[channel] && !far_ahead;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q  <= '0;
      hold_q     <= 1'b0;
      hold_due_q <= 1'b0;
    end else begin
      running_q  <= running_i;
      hold_q     <= hold;
      hold_due_q <= hold_q;
    end
  end

  always_comb begin
    if (!init_q) begin
      guard_holds_interrupt : assert (!hold_due_q || !irq_allow_i);
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

  // Proof aids on the start queue, not run in simulation
  always_comb begin
    if (!init_q) begin
      lemma_open_pending : assert (open_q == pending_i);
      lemma_head_pending : assert (!head_valid_i || pending_i[head_trig_i]);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      start_seen : cover (start_i);
      second_start_seen : cover (start_i && (open_q != started_i));
      guard_hold_seen : cover (hold_due_q && (open_q == '0));
      guard_release_seen : cover (hold_q && !hold && armed_i[watch_i]);
    end
  end

endmodule
