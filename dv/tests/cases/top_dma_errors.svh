// ============================================================================
// top_dma_errors.svh  Read error on one system memory row
// ============================================================================

task automatic hook_configure();
  sysmem.inject_address_error(32'h0003_0500, RESP_SLVERR, 1'b1, 1'b0);
endtask

task automatic hook_before_release();
endtask

task automatic hook_running();
  wait (program_done);
endtask

task automatic hook_after_end();
endtask
