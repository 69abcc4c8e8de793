// ============================================================================
// mbp_tb_clkrst.sv  Clock, hard reset and cycle counter
// ============================================================================

module mbp_tb_clkrst #(
    parameter int unsigned PERIOD_PS = 2713,
    parameter int unsigned RESET_CYCLES = 16
) (
    output logic        clk_o,
    output logic        rst_no,
    output logic [63:0] cycle_o
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned HIGH_PS = PERIOD_PS / 2;
  localparam int unsigned LOW_PS = PERIOD_PS - HIGH_PS;

  logic                   clock = 1'b0;
  logic                   reset_n = 1'b0;
  logic            [63:0] cycle = '0;

  // Cycle stamps of the last reset and its count since time zero
  longint unsigned        reset_assert_cycle = 0;
  longint unsigned        reset_release_cycle = 0;
  int unsigned            reset_count = 0;

  assign clk_o   = clock;
  assign rst_no  = reset_n;
  assign cycle_o = cycle;

  // ==========================================================================
  // Clock and cycle counter
  // ==========================================================================
  initial begin
    forever begin
      #(HIGH_PS) clock = 1'b1;
      #(LOW_PS) clock = 1'b0;
    end
  end

  // Cycle N is the period in which cycle_o equals N. A process that wakes on
  // the rising edge still reads the number of the cycle that just ended, and
  // a nonblocking drive made there appears in the next cycle.
  always @(posedge clock) cycle <= cycle + 64'd1;

  // ==========================================================================
  // Reset control
  // ==========================================================================

  // Every task changes reset on a rising edge, so reset is low for whole cycles
  task automatic hold_reset();
    @(posedge clock);
    reset_n <= 1'b0;
    reset_assert_cycle = cycle + 1;
    reset_count++;
  endtask

  // Returns in the middle of the first cycle out of reset, so the caller's
  // next actions do not race the reset branches of the models on the edge.
  task automatic release_reset();
    @(posedge clock);
    reset_n <= 1'b1;
    reset_release_cycle = cycle + 1;
    @(negedge clock);
  endtask

  task automatic assert_reset(input int unsigned cycles = RESET_CYCLES);
    if (cycles == 0) begin
      mbp_tb_pkg::note_error($sformatf("%m: a reset must last at least one cycle"));
      return;
    end
    hold_reset();
    repeat (cycles - 1) @(posedge clock);
    release_reset();
  endtask

  // Returns on the rising edge that ends cycle target - 1
  task automatic wait_until_cycle(input longint unsigned target);
    do @(posedge clock); while (cycle + 1 < target);
    if (cycle + 1 != target) begin
      mbp_tb_pkg::note_error($sformatf("%m: cycle %0d had already begun", target));
    end
  endtask

  // Reset is low from cycle start_cycle on while the caller's other processes
  // keep their traffic running.
  task automatic reset_at(input longint unsigned start_cycle,
                          input int unsigned cycles = RESET_CYCLES);
    if (cycles == 0) begin
      mbp_tb_pkg::note_error($sformatf("%m: a reset must last at least one cycle"));
      return;
    end
    wait_until_cycle(start_cycle);
    reset_n <= 1'b0;
    reset_assert_cycle = cycle + 1;
    reset_count++;
    repeat (cycles - 1) @(posedge clock);
    release_reset();
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clock);
  endtask

endmodule
