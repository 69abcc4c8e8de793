// ============================================================================
// mbp_watchdog.sv  Cycle limit of a simulation run
// ============================================================================

module mbp_watchdog #(
    parameter longint unsigned DEFAULT_MAX_CYCLES = 2_000_000
) (
    input logic        clk_i,
    input logic [63:0] cycle_i
);

  longint unsigned max_cycles = DEFAULT_MAX_CYCLES;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  always @(posedge clk_i) begin
    if (cycle_i + 1 >= max_cycles) begin
      $display("TEST FAILED: watchdog expired at cycle %0d", cycle_i);
      $fatal(1, "watchdog expired at cycle %0d (+max_cycles=%0d)", cycle_i, max_cycles);
    end
  end

endmodule
