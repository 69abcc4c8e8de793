// ============================================================================
// top_irq_wfi.svh  Host doorbell during the controller's wait
// ============================================================================

localparam logic [17:0] WFI_MBX_H2C_BELL = 18'h2_8020;
localparam logic [17:0] WFI_MBX_C2H_MSG1 = 18'h2_8014;
localparam logic [31:0] WFI_HANDOVER = 32'h77;

int bell_log = 0;

// Register bus cycles of the host's doorbell writes, as the model numbers them
always @(posedge clk) begin
  if (bell_log != 0 && mbp_tb_pkg::core_running && dut.u_mbx.irq_h2c_o === 1'b1) begin
    $fwrite(bell_log, "%0d\n", mbp_tb_pkg::core_count);
  end
end

task automatic hook_configure();
  string path;
  if ($value$plusargs("h2c_bell_log=%s", path)) begin
    bell_log = $fopen(path, "w");
    if (bell_log == 0) note_error($sformatf("cannot open %s", path));
  end else begin
    note_error("the doorbell log needs +h2c_bell_log");
  end
endtask

task automatic hook_before_release();
endtask

task automatic hook_running();
  logic [31:0] data;
  do host.read(WFI_MBX_C2H_MSG1, data); while (data !== WFI_HANDOVER && !program_done);
  if (data === WFI_HANDOVER) host.write(WFI_MBX_H2C_BELL, 32'h1);
  else note_error("the program ended before the hand-over");
  wait (program_done);
endtask

task automatic hook_after_end();
  if (bell_log != 0) $fclose(bell_log);
endtask
