// ============================================================================
// mbp_job_cover.sv  Test plan cover points of job ends
// ============================================================================

module mbp_job_cover
  import mbp_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    wfi_enter_i,
    input logic                    in_job_i,
    input logic                    retire_i,
    input logic [NUM_TRIGGERS-1:0] fire_i
);

  // ==========================================================================
  // Fires at the end of a job
  // ==========================================================================

  // The WFI that ends a job is in execute while the job still runs
  cover_fire_at_wfi :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wfi_enter_i && in_job_i && (fire_i != '0));

  // That WFI is the job's last instruction and retires one cycle later
  cover_trig_at_job_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (wfi_enter_i && in_job_i) ##1 (retire_i && (fire_i != '0)));

endmodule
