// ============================================================================
// top_demap_reset.svh  Host side of the DEMAP core reset test
// ============================================================================

localparam logic [17:0] RESET_MBX_H2C_MSG0 = 18'h2_8000;
localparam logic [17:0] RESET_MBX_C2H_MSG2 = 18'h2_8018;
localparam logic [17:0] RESET_GLB_CTRL = 18'h2_0008;
localparam logic [17:0] RESET_VMAC_STATUS = 18'h2_5000;
localparam logic [17:0] RESET_VMAC_RETIRED = 18'h2_500C;
localparam logic [31:0] RESET_SIGNAL = 32'h55;
localparam logic [31:0] SECOND_RUN = 32'd2;

task automatic hook_configure();
endtask

task automatic hook_before_release();
endtask

// The DEMAP in flight at the signal needs about 2060 cycles, so the reset
// below always cuts it.
task automatic hook_running();
  logic [31:0] data;

  // Signal of the first run
  do host.read(RESET_MBX_C2H_MSG2, data); while (data !== RESET_SIGNAL);
  host.write(RESET_MBX_H2C_MSG0, SECOND_RUN);
  host.read_check(RESET_VMAC_RETIRED, 32'd1);
  host.read_check(RESET_VMAC_STATUS, 32'h2, 32'h3);

  // Core reset, and reads as soon as the release is answered
  host.write(RESET_GLB_CTRL, 32'h1);
  host.read(RESET_VMAC_STATUS, data, RESP_SLVERR);
  host.write(RESET_GLB_CTRL, 32'h0);
  host.read(RESET_VMAC_RETIRED, data);
  if (data !== 32'h0) note_error($sformatf("VMAC_RETIRED 0x%h after the core reset", data));
  wait (program_done);
endtask

task automatic hook_after_end();
endtask
