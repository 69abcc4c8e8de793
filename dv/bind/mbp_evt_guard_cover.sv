// ============================================================================
// mbp_evt_guard_cover.sv  Cover point of the interrupt guard index
// ============================================================================

module mbp_evt_guard_cover
  import mbp_pkg::*;
  import mbp_evt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Front end
    input sample_index_t [NUM_CHANNELS-1:0] next_index_i,
    input sample_index_t [NUM_CHANNELS-1:0] guard_index_i,
    input logic          [NUM_CHANNELS-1:0] running_i,

    // Trigger table and guard
    input sample_index_t [NUM_TRIGGERS-1:0]                trig_index_i,
    input logic          [NUM_TRIGGERS-1:0][CHANNEL_W-1:0] trig_channel_i,
    input logic          [NUM_TRIGGERS-1:0]                armed_i,
    input logic          [     GUARD_W-1:0]                guard_i,

    // Controller
    input logic irq_allow_i
);

  // The guard acts two cycles after it sees the trigger table
  localparam int unsigned INDEX_MSB = SAMPLE_INDEX_W - 1;
  localparam int unsigned GUARD_DELAY = 2;

  sample_index_t [NUM_CHANNELS-1:0] next_index_q;
  sample_index_t [NUM_CHANNELS-1:0] guard_index_q;
  logic          [NUM_CHANNELS-1:0] running_q;

  always_ff @(posedge clk_i) begin
    next_index_q  <= next_index_i;
    guard_index_q <= guard_index_i;
    if (!rst_ni) begin
      running_q <= '0;
    end else begin
      running_q <= running_i;
    end
  end

  // ==========================================================================
  // Hold by the guard index alone
  // ==========================================================================

  // An output waits in the output FIFO, so the guard index is ahead of the
  // next index, and only the guard index brings the trigger within the guard
  logic [NUM_TRIGGERS-1:0] guard_only;

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_trigger
    sample_index_t guard_lead;
    sample_index_t next_lead;
    logic          guard_far;
    logic          next_far;

    assign guard_lead = trig_index_i[t] - guard_index_q[trig_channel_i[t]];
    assign next_lead = trig_index_i[t] - next_index_q[trig_channel_i[t]];
    assign guard_far = !guard_lead[INDEX_MSB] && (guard_lead > sample_index_t'(guard_i));
    assign next_far = !next_lead[INDEX_MSB] && (next_lead > sample_index_t'(guard_i));
    assign guard_only[t] = armed_i[t] && running_q[trig_channel_i[t]] && !guard_far && next_far;
  end

  cover_guard_hold_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (guard_only != '0) ##GUARD_DELAY !irq_allow_i);

endmodule
