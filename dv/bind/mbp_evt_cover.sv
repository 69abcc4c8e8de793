// ============================================================================
// mbp_evt_cover.sv  Test plan cover points of the trigger unit
// ============================================================================

module mbp_evt_cover
  import mbp_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    start_i,
    input logic [NUM_TRIGGERS-1:0] fire_i,
    input logic [NUM_TRIGGERS-1:0] started_i,
    input logic [     NUM_IRQ-1:0] status_set_i,
    input logic [     NUM_IRQ-1:0] status_clear_i
);

  // A fire is decided two cycles after its sample is stored and an on-time
  // start follows four cycles later, which puts the job's first instruction
  // in execute 9 cycles after the sample.
  localparam int unsigned FIRE_TO_START = 4;

  // ==========================================================================
  // Job starts
  // ==========================================================================
  cover_job_on_time :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (fire_i != '0) ##FIRE_TO_START (start_i && ((started_i & $past(fire_i, FIRE_TO_START)) != '0)));

  cover_trig_pair :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !$onehot0(fire_i));

  // ==========================================================================
  // Status registers
  // ==========================================================================
  cover_w1c_at_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (status_set_i & status_clear_i) != '0);

endmodule
