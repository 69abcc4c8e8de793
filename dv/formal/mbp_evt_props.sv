// ============================================================================
// mbp_evt_props.sv  Job start proof properties
// ============================================================================

module mbp_evt_props
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_i,

    input logic                    wfi_wait_i,
    input logic                    start_i,
    input logic [NUM_TRIGGERS-1:0] fire_i,
    input logic [NUM_TRIGGERS-1:0] started_i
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
  // Reachability
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      start_seen : cover (start_i);
      second_start_seen : cover (start_i && (open_q != started_i));
    end
  end

endmodule
