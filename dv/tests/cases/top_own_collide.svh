// ============================================================================
// top_own_collide.svh  Host ownership commands beside the controller's
// ============================================================================

localparam logic [17:0] REG_OWN_CMD = 18'h2_2000;
localparam logic [17:0] REG_OWN_TABLE = 18'h2_2004;
localparam int unsigned COLLIDE_BANK = 7;
localparam int unsigned MIN_COMMANDS = 64;

// RELEASE of the bank named for the ALU, which the controller claims and
// releases in turn
localparam logic [31:0] RELEASE_COMMAND = 32'h1 | (32'(COLLIDE_BANK) << 4) | (32'h1 << 8);

// ==========================================================================
// Hooks
// ==========================================================================

task automatic hook_configure();
endtask

task automatic hook_before_release();
endtask

// Each command is served either in the cycle after a controller command on
// the bank or while the bank is free, so every one must get SLVERR
task automatic hook_running();
  int unsigned commands = 0;
  while (!program_done) begin
    host.write(REG_OWN_CMD, RELEASE_COMMAND, 4'hF, RESP_SLVERR);
    commands++;
  end
  $display("host: %0d ownership commands refused", commands);
  if (commands < MIN_COMMANDS) begin
    note_error($sformatf("only %0d host ownership commands were made", commands));
  end
endtask

task automatic hook_after_end();
  host.read_check(REG_OWN_TABLE, 32'h0);
endtask
