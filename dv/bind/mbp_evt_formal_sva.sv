// ============================================================================
// mbp_evt_formal_sva.sv  Interrupt guard proof property as concurrent assertions
// ============================================================================

module mbp_evt_formal_sva
  import mbp_pkg::*;
  import mbp_evt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Front end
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

  // The guard of cycle c sees the guard indices and running states of c-3
  // and the trigger table, EVT_ARMED and EVT_GUARD of c-2
  localparam int unsigned INDEX_MSB = SAMPLE_INDEX_W - 1;
  localparam int unsigned GUARD_DELAY = 2;

  sample_index_t [NUM_CHANNELS-1:0] guard_index_q;
  logic          [NUM_CHANNELS-1:0] running_q;

  always_ff @(posedge clk_i) begin
    guard_index_q <= guard_index_i;
    if (!rst_ni) begin
      running_q <= '0;
    end else begin
      running_q <= running_i;
    end
  end

  // ==========================================================================
  // Interrupt guard
  // ==========================================================================
  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_guard
    sample_index_t lead;
    logic          far_ahead;
    logic          hold;

    assign lead      = trig_index_i[t] - guard_index_q[trig_channel_i[t]];
    assign far_ahead = !lead[INDEX_MSB] && (lead > sample_index_t'(guard_i));
    assign hold      = armed_i[t] && running_q[trig_channel_i[t]] && !far_ahead;

    // A hold seen in a hard reset cycle is dropped with the trigger table
    guard_holds_interrupt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni && hold |-> ##GUARD_DELAY !irq_allow_i)
    else $error("evt: interrupt allowed although trigger %0d lies within the guard", t);
  end

endmodule
