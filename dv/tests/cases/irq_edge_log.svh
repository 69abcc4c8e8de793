// ============================================================================
// irq_edge_log.svh  irq_o edges in controller cycles for the model
// ============================================================================

int irq_log = 0;
logic irq_logged = 1'b0;

// ==========================================================================
// Edge log in controller cycles
// ==========================================================================

// Edges go to the log with the controller cycle in which irq_o first has
// its new level, as the model numbers them
always @(posedge clk) begin
  if (irq_log != 0 && mbp_tb_pkg::core_running && irq !== irq_logged) begin
    $fwrite(irq_log, "%s %0d\n", irq === 1'b1 ? "rise" : "fall", mbp_tb_pkg::core_count);
    irq_logged = irq;
  end
end

function automatic longint core_cycle_of(input longint unsigned tb_cycle);
  return longint'(tb_cycle) - (longint'(cycle) - mbp_tb_pkg::core_count);
endfunction

task automatic open_irq_log();
  string path;
  if ($value$plusargs("irq_log=%s", path)) begin
    irq_log = $fopen(path, "w");
    if (irq_log == 0) note_error($sformatf("cannot open %s", path));
  end else begin
    note_error("the irq_o edge log needs +irq_log");
  end
endtask

task automatic close_irq_log();
  if (irq_log != 0) $fclose(irq_log);
endtask
