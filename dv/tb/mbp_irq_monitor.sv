// ============================================================================
// mbp_irq_monitor.sv  Interrupt line recorder and checks
// ============================================================================

module mbp_irq_monitor (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] cycle_i,
    input logic        irq_i
);

  import mbp_tb_pkg::*;

  // Cycle in which the line was first seen high or low again
  longint unsigned rise_cycles             [$];
  longint unsigned fall_cycles             [$];

  logic            previous = 1'b0;
  event            sampled;
  bit              reset_applied = 1'b0;
  bit              unknown_reported = 1'b0;

  // ==========================================================================
  // Edge recorder
  // ==========================================================================

  // The line is known from the cycle after the first reset edge on
  always @(posedge clk_i) begin
    if (reset_applied && $isunknown(irq_i)) begin
      if (!unknown_reported) begin
        note_error($sformatf("%m: irq_o unknown at cycle %0d", cycle_i));
      end
      unknown_reported = 1'b1;
    end else begin
      unknown_reported = 1'b0;
    end
    if (irq_i === 1'b1 && previous !== 1'b1) rise_cycles.push_back(cycle_i);
    if (irq_i === 1'b0 && previous === 1'b1) fall_cycles.push_back(cycle_i);
    previous = irq_i;
    if (!rst_ni) reset_applied = 1'b1;
    ->sampled;
  end

  // ==========================================================================
  // Test interface
  // ==========================================================================

  // The tasks wait for the recorder rather than the clock, so the records
  // already hold the edge that they return on.
  task automatic poll_irq(input int unsigned timeout_cycles, output bit seen);
    seen = 1'b0;
    repeat (timeout_cycles) begin
      @(sampled);
      if (previous === 1'b1) begin
        seen = 1'b1;
        return;
      end
    end
  endtask

  task automatic wait_for_irq(input int unsigned timeout_cycles);
    bit seen;
    poll_irq(timeout_cycles, seen);
    if (!seen) begin
      note_error($sformatf("%m: no interrupt within %0d cycles (cycle %0d)", timeout_cycles, cycle_i
                 ));
    end
  endtask

  task automatic wait_for_irq_low(input int unsigned timeout_cycles);
    repeat (timeout_cycles) begin
      @(sampled);
      if (previous === 1'b0) return;
    end
    note_error($sformatf(
               "%m: interrupt still high after %0d cycles (cycle %0d)", timeout_cycles, cycle_i));
  endtask

  task automatic expect_no_irq(input int unsigned cycles);
    repeat (cycles) begin
      @(sampled);
      if (previous !== 1'b0) begin
        note_error($sformatf(
                   "%m: interrupt %b at cycle %0d where none was expected", previous, cycle_i));
        return;
      end
    end
  endtask

  function automatic void clear_records();
    rise_cycles.delete();
    fall_cycles.delete();
  endfunction

  function automatic void print_records();
    foreach (rise_cycles[edge_index]) begin
      $display("%m: rise %0d at cycle %0d", edge_index, rise_cycles[edge_index]);
    end
    foreach (fall_cycles[edge_index]) begin
      $display("%m: fall %0d at cycle %0d", edge_index, fall_cycles[edge_index]);
    end
  endfunction

endmodule
