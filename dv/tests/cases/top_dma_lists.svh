// ============================================================================
// top_dma_lists.svh  Read error row and outstanding burst checks
// ============================================================================

localparam int unsigned LISTS_MAX_OUTSTANDING = 8;

int unsigned lists_reads_at_error = 0;

task automatic watch_first_error();
  @(posedge clk iff (m_axi_rvalid && m_axi_rready && m_axi_rresp != RESP_OKAY));
  lists_reads_at_error = sysmem.outstanding_reads();
endtask

task automatic hook_configure();
  sysmem.inject_address_error(32'h0002_6580, RESP_SLVERR, 1'b1, 1'b0);
  fork
    watch_first_error();
  join_none
endtask

task automatic hook_before_release();
endtask

task automatic hook_running();
  wait (program_done);
endtask

// The response delays of the list line hold bursts back long enough for
// the DMA to reach its limit in both directions.
task automatic hook_after_end();
  if (sysmem.max_outstanding_reads != LISTS_MAX_OUTSTANDING ||
      sysmem.max_outstanding_writes != LISTS_MAX_OUTSTANDING ||
      sysmem.max_outstanding_total != LISTS_MAX_OUTSTANDING) begin
    note_error($sformatf(
               "at most %0d read, %0d write and %0d bursts outstanding, expected %0d",
               sysmem.max_outstanding_reads,
               sysmem.max_outstanding_writes,
               sysmem.max_outstanding_total,
               LISTS_MAX_OUTSTANDING
               ));
  end
  if (lists_reads_at_error < 2) begin
    note_error($sformatf("%0d read bursts outstanding at the error beat", lists_reads_at_error));
  end
endtask
