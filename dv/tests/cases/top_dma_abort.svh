// ============================================================================
// top_dma_abort.svh  Abort test copy checks, AXI log and stimulus
// ============================================================================

localparam logic [31:0] ABORT_LONG_DATA = 32'h0002_0000;
localparam logic [31:0] ABORT_SHORT_DATA = 32'h0003_0000;
localparam logic [31:0] ABORT_GAP_DATA = 32'h0003_8000;
localparam logic [31:0] ABORT_SAVED_LONG = 32'h0005_0000;
localparam logic [31:0] ABORT_SAVED_SHORT = 32'h0006_0000;
localparam logic [31:0] ABORT_GAP_SAVE = 32'h0007_0000;
localparam int unsigned ABORT_LONG_ROWS = 160;
localparam int unsigned ABORT_SHORT_ROWS = 64;
localparam int unsigned ABORT_SAVED_ROWS = 2 * ABORT_LONG_ROWS;
localparam int unsigned ABORT_ROW_BYTES = 16;
localparam int unsigned ABORT_AW_RELEASE = 4;

int unsigned first_idle_starts = 0;
int abort_log = 0;
bit abort_write_error = 1'b0;
bit gap_held = 1'b0;
int unsigned gap_aw_stall = 0;

// Same pattern as the row_address samples of the setup file
function automatic logic [127:0] abort_row(input logic [31:0] address);
  return {address ^ 32'hA5A5_0003, address ^ 32'h5A5A_0002, ~address, address};
endfunction

// ============================================================================
// AXI event log
// ============================================================================

// Port handshakes and the first idle cycle of every list, in controller
// cycles. The model takes from it which rows an abort let through. An
// address handshake also gives the cycle in which its request was first
// presented.
longint ar_presented = -1;
longint aw_presented = -1;

always @(posedge clk) begin
  if (abort_log != 0 && mbp_tb_pkg::core_running) begin
    if (m_axi_arvalid === 1'b1 && ar_presented < 0) ar_presented = mbp_tb_pkg::core_count;
    if (m_axi_awvalid === 1'b1 && aw_presented < 0) aw_presented = mbp_tb_pkg::core_count;
    if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
      $fwrite(abort_log, "ar %0d %08x %0d %0d\n", mbp_tb_pkg::core_count, m_axi_araddr,
              m_axi_arlen, ar_presented);
      ar_presented = -1;
    end
    if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1)
      $fwrite(abort_log, "r %0d %0d %0d\n", mbp_tb_pkg::core_count, m_axi_rresp, m_axi_rlast);
    if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
      $fwrite(abort_log, "aw %0d %08x %0d %0d\n", mbp_tb_pkg::core_count, m_axi_awaddr,
              m_axi_awlen, aw_presented);
      aw_presented = -1;
    end
    if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1)
      $fwrite(abort_log, "w %0d %04x %0d\n", mbp_tb_pkg::core_count, m_axi_wstrb, m_axi_wlast);
    if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1)
      $fwrite(abort_log, "b %0d %0d\n", mbp_tb_pkg::core_count, m_axi_bresp);
  end
end

// ============================================================================
// Stimulus
// ============================================================================

// The first cycle with BUSY at 0 after an abort, with a START written in it
task automatic watch_first_idle_cycle();
  logic was_busy = 1'b0;
  logic stopping = 1'b0;
  forever begin
    @(posedge clk);
    if (!rst_n) begin
      was_busy = 1'b0;
      stopping = 1'b0;
      continue;
    end
    if (was_busy && !dma_busy && abort_log != 0 && mbp_tb_pkg::core_running)
      $fwrite(abort_log, "idle %0d\n", mbp_tb_pkg::core_count);
    if (was_busy && !dma_busy && stopping && check_reset.start_write) begin
      first_idle_starts++;
      $display("START in the first idle cycle %0d after an abort", cycle);
    end
    if (check_reset.abort_write && dma_busy) stopping = 1'b1;
    else if (!dma_busy) stopping = 1'b0;
    was_busy = dma_busy;
  end
endtask

// Hold the write address channel from the first read of the gap list's data
// until a few cycles after the abort, so the SAVE behind it starts no burst
// before the abort.
task automatic hold_gap_writes();
  @(posedge clk iff m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 &&
    m_axi_araddr == ABORT_GAP_DATA);
  gap_aw_stall = sysmem.aw_stall;
  sysmem.aw_stall = 100;
  @(posedge clk iff check_reset.abort_write && dma_busy);
  repeat (ABORT_AW_RELEASE) @(posedge clk);
  sysmem.aw_stall = gap_aw_stall;
  gap_held = 1'b1;
  $display("write addresses held for the abort between descriptors up to cycle %0d", cycle);
endtask

task automatic hook_configure();
  string path;
  int unsigned seed = 0;
  if ($value$plusargs("axi_log=%s", path)) begin
    abort_log = $fopen(path, "w");
    if (abort_log == 0) note_error($sformatf("cannot open %s", path));
  end

  // Even seeds answer the SAVE's first write burst with SLVERR
  void'($value$plusargs("tb_seed=%d", seed));
  abort_write_error = seed % 2 == 0;
  if (abort_write_error) sysmem.inject_address_error(ABORT_GAP_SAVE, RESP_SLVERR, 1'b0, 1'b1);

  fork
    watch_first_idle_cycle();
    hold_gap_writes();
  join_none
endtask

task automatic hook_before_release();
endtask

task automatic hook_running();
  wait (program_done);
endtask

// ============================================================================
// Checks
// ============================================================================

// The completed descriptors and the short list must have copied their rows
task automatic check_copy(input string name, input logic [31:0] source, input logic [31:0] target,
                          input int unsigned rows);
  int unsigned mismatches = 0;
  for (int unsigned r = 0; r < rows; r++) begin
    if (!sysmem.row_exists(
            target + 32'(ABORT_ROW_BYTES * r)
        ) || sysmem.peek(
            target + 32'(ABORT_ROW_BYTES * r)
        ) !== abort_row(
            source + 32'(ABORT_ROW_BYTES * r)
        )) begin
      mismatches++;
    end
  end
  if (mismatches != 0) note_error($sformatf("%s: %0d of %0d rows differ", name, mismatches, rows));
  else $display("%s: %0d rows copied", name, rows);
endtask

task automatic hook_after_end();
  int unsigned errors_expected = abort_write_error ? 1 : 0;
  check_copy("completed descriptors", ABORT_LONG_DATA, ABORT_SAVED_LONG, ABORT_SAVED_ROWS);
  check_copy("short list", ABORT_SHORT_DATA, ABORT_SAVED_SHORT, ABORT_SHORT_ROWS);
  if (sysmem.row_exists(ABORT_GAP_SAVE)) note_error("the SAVE behind the gap abort wrote a row");
  if (first_idle_starts == 0)
    note_error("no START was written in the first idle cycle after an abort");
  if (!gap_held) note_error("the write addresses were never held for the gap abort");
  if (sysmem.error_response_count != errors_expected) begin
    note_error($sformatf(
               "%0d error responses, expected %0d", sysmem.error_response_count, errors_expected));
  end
  if (abort_log != 0) begin
    $fclose(abort_log);
    abort_log = 0;
  end
endtask
