// ============================================================================
// mbp_evt_chk.sv  Trigger unit start and interrupt assertions
// ============================================================================

module mbp_evt_chk
  import mbp_pkg::*;
  import mbp_evt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_i,

    // Job start
    input logic                    start,
    input logic                    wfi_wait,
    input logic [NUM_TRIGGERS-1:0] fire,
    input logic [NUM_TRIGGERS-1:0] started,
    input logic [NUM_TRIGGERS-1:0] armed,

    // Interrupt output
    input logic                   irq_o,
    input logic [NUM_IRQ-1:0] status,
    input logic [NUM_IRQ-1:0] en_host
);

  // A fire is decided two cycles after its sample is stored, and its start is
  // due six cycles after the sample
  localparam int unsigned FIRE_TO_START = 4;
  localparam int unsigned AGE_W = 4;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  logic [NUM_TRIGGERS-1:0]            open_q;
  logic [NUM_TRIGGERS-1:0][AGE_W-1:0] age_q;
  logic                               irq_expected_q;

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_track
    always_ff @(posedge clk_i) begin
      if (!rst_ni || core_rst_i) begin
        open_q[t] <= 1'b0;
        age_q[t]  <= '0;
      end else if (fire[t]) begin
        open_q[t] <= 1'b1;
        age_q[t]  <= AGE_W'(1);
      end else begin
        if (started[t]) begin
          open_q[t] <= 1'b0;
        end
        if (!(&age_q[t])) begin
          age_q[t] <= age_q[t] + AGE_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_expected_q <= 1'b0;
    end else begin
      irq_expected_q <= |(status & en_host);
    end
  end

  // ==========================================================================
  // Job start
  // ==========================================================================
  start_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> wfi_wait)
  else $error("job start while the controller is not waiting");

  one_start_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(started))
  else $error("more than one trigger started in a cycle");

  start_names_trigger :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start == (|started))
  else $error("job start without exactly one started trigger");

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_start
    start_after_fire :
    assert property (@(posedge clk_i) disable iff (!rst_ni) started[t] |-> open_q[t])
    else $error("trigger %0d started without a fire", t);

    start_not_early :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started[t] |-> (age_q[t] >= AGE_W'(FIRE_TO_START)))
    else $error("trigger %0d started %0d cycles after its fire", t, $sampled(age_q[t]));

    fire_disarms :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fire[t] |=> !armed[t])
    else $error("trigger %0d still armed after its fire", t);

    no_fire_while_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_rst_i) fire[t] |-> !open_q[t])
    else $error("trigger %0d fired with its start still pending", t);
  end

  // ==========================================================================
  // Interrupt output
  // ==========================================================================
  irq_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == irq_expected_q)
  else $error("irq_o is not the registered OR of enabled status");

endmodule
