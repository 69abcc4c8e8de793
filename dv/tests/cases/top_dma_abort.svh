// ============================================================================
// top_dma_abort.svh  Lists of the abort test and its copy checks
// ============================================================================

localparam logic [31:0] ABORT_LONG_LIST = 32'h0000_1000;
localparam logic [31:0] ABORT_SHORT_LIST = 32'h0000_1100;
localparam logic [31:0] ABORT_SAVE_LIST = 32'h0000_1200;
localparam logic [31:0] ABORT_LONG_DATA = 32'h0002_0000;
localparam logic [31:0] ABORT_SHORT_DATA = 32'h0003_0000;
localparam logic [31:0] ABORT_SAVED_LONG = 32'h0005_0000;
localparam logic [31:0] ABORT_SAVED_SHORT = 32'h0006_0000;
localparam int unsigned ABORT_LONG_COUNT = 6;
localparam int unsigned ABORT_LONG_ROWS = 160;
localparam int unsigned ABORT_SHORT_ROWS = 64;
localparam int unsigned ABORT_SAVED_ROWS = 2 * ABORT_LONG_ROWS;
localparam int unsigned ABORT_ROW_BYTES = 16;
localparam int unsigned ABORT_ROW_SAMPLES = 4;
localparam bit ABORT_LOAD = 1'b0;
localparam bit ABORT_SAVE = 1'b1;

int unsigned first_idle_starts = 0;

function automatic logic [127:0] abort_descriptor(
    input logic [31:0] next, input logic [31:0] system, input int unsigned bank,
    input int unsigned offset, input int unsigned rows, input bit save, input bit last);
  logic [31:0] word2;
  logic [31:0] word3;
  word2 = 32'(offset) | (32'(bank) << 12) | (32'(rows) << 16);
  word3 = 32'(save) | (32'(last) << 2);
  return {word3, word2, system, next};
endfunction

// Every word of a data row differs, so a row moved to the wrong place shows
function automatic logic [127:0] abort_row(input logic [31:0] address);
  return {address ^ 32'hA5A5_0003, address ^ 32'h5A5A_0002, ~address, address};
endfunction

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
    if (was_busy && !dut.u_dma.busy_o && stopping && check_reset.start_write) begin
      first_idle_starts++;
      $display("START in the first idle cycle %0d after an abort", cycle);
    end
    if (check_reset.abort_write && dut.u_dma.busy_o) stopping = 1'b1;
    else if (!dut.u_dma.busy_o) stopping = 1'b0;
    was_busy = dut.u_dma.busy_o;
  end
endtask

task automatic hook_configure();
  logic [31:0] next;
  for (int unsigned d = 0; d < ABORT_LONG_COUNT; d++) begin
    next = ABORT_LONG_LIST + 32'(ABORT_ROW_BYTES * (d + 1));
    sysmem.poke(ABORT_LONG_LIST + 32'(ABORT_ROW_BYTES * d), abort_descriptor(
                next,
                ABORT_LONG_DATA + 32'(ABORT_ROW_BYTES * ABORT_LONG_ROWS * d),
                0,
                ABORT_ROW_SAMPLES * ABORT_LONG_ROWS * d,
                ABORT_LONG_ROWS,
                ABORT_LOAD,
                d == ABORT_LONG_COUNT - 1
                ));
  end
  for (int unsigned r = 0; r < ABORT_LONG_COUNT * ABORT_LONG_ROWS; r++) begin
    sysmem.poke(ABORT_LONG_DATA + 32'(ABORT_ROW_BYTES * r), abort_row(
                ABORT_LONG_DATA + 32'(ABORT_ROW_BYTES * r)));
  end

  sysmem.poke(ABORT_SHORT_LIST, abort_descriptor(
              ABORT_SHORT_LIST + 32'(ABORT_ROW_BYTES),
              ABORT_SHORT_DATA,
              1,
              0,
              ABORT_SHORT_ROWS,
              ABORT_LOAD,
              1'b0
              ));
  sysmem.poke(ABORT_SHORT_LIST + 32'(ABORT_ROW_BYTES), abort_descriptor(
              '0, ABORT_SAVED_SHORT, 1, 0, ABORT_SHORT_ROWS, ABORT_SAVE, 1'b1));
  for (int unsigned r = 0; r < ABORT_SHORT_ROWS; r++) begin
    sysmem.poke(ABORT_SHORT_DATA + 32'(ABORT_ROW_BYTES * r), abort_row(
                ABORT_SHORT_DATA + 32'(ABORT_ROW_BYTES * r)));
  end

  sysmem.poke(ABORT_SAVE_LIST, abort_descriptor(
              '0, ABORT_SAVED_LONG, 0, 0, ABORT_SAVED_ROWS, ABORT_SAVE, 1'b1));
  fork
    watch_first_idle_cycle();
  join_none
endtask

task automatic hook_before_release();
endtask

task automatic hook_running();
  wait (program_done);
endtask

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
  check_copy("completed descriptors", ABORT_LONG_DATA, ABORT_SAVED_LONG, ABORT_SAVED_ROWS);
  check_copy("short list", ABORT_SHORT_DATA, ABORT_SAVED_SHORT, ABORT_SHORT_ROWS);
  if (first_idle_starts == 0)
    note_error("no START was written in the first idle cycle after an abort");
endtask
