// ============================================================================
// tb_mbp_cgen.sv  Unit testbench of the code generator
// ============================================================================

module tb_mbp_cgen;
  timeunit 1ns; timeprecision 1ps;

  import mbp_pkg::*;
  import mbp_tb_pkg::*;

  localparam int unsigned CHIP_BITS = NUM_CTX * CHIPS_PER_STEP * CODE_W;
  localparam int unsigned MAX_REPORTS = 20;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;
  logic        core_rst = 1'b0;

  mbp_tb_clkrst u_clkrst (
      .clk_o  (clk),
      .rst_no (rst_n),
      .cycle_o(cycle)
  );

  mbp_watchdog #(
      .DEFAULT_MAX_CYCLES(200_000)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  mbp_regbus_if bus ();
  mbp_code_if code ();

  mbp_cgen u_dut (
      .clk_i (clk),
      .rst_ni(rst_n && !core_rst),
      .bus   (bus),
      .code  (code)
  );

  initial begin
    bus.req      = 1'b0;
    bus.we       = 1'b0;
    bus.host     = 1'b0;
    bus.addr     = '0;
    bus.wdata    = '0;
    code.advance = 1'b0;
    code.count   = '0;
  end

  // ==========================================================================
  // Stimulus and checks, one case line per cycle
  // ==========================================================================
  // Each line: advance, count, operation, page offset, data and the expected
  // chips of all contexts. N is idle, W a write, R a read whose data is the
  // expected value, E and F a write and a read of an offset with no
  // register, Z a core reset in that cycle.
  string       cases_path;
  int          cases_file;
  int unsigned lines = 0;
  int unsigned checked_chips = 0;
  int unsigned checked_reads = 0;
  int unsigned reports = 0;

  function automatic void report(input string message);
    if (reports < MAX_REPORTS) note_error(message);
    else error_count++;
    reports++;
  endfunction

  function automatic string chip_text(input logic [CHIP_BITS-1:0] chips, input int unsigned ctx);
    string text = "";
    for (int unsigned k = 0; k < CHIPS_PER_STEP; k++) begin
      text = {text, $sformatf(" %0d", chips[CODE_W*(CHIPS_PER_STEP*ctx+k)+:CODE_W])};
    end
    return text;
  endfunction

  initial begin
    int                    advance;
    int                    count;
    string                 op;
    logic  [  PAGE_AW-1:0] offset;
    logic  [     XLEN-1:0] data;
    logic  [CHIP_BITS-1:0] expected;
    logic  [CHIP_BITS-1:0] seen;
    bit                    read_pending;
    logic  [     XLEN-1:0] read_expected;
    logic  [  PAGE_AW-1:0] read_offset;

    read_pending = 1'b0;
    if (!$value$plusargs("cases=%s", cases_path)) $fatal(1, "no +cases= given");
    cases_file = $fopen(cases_path, "r");
    if (cases_file == 0) $fatal(1, "cannot open %s", cases_path);

    u_clkrst.assert_reset();

    // Drive in the first half of a cycle, check in the second
    while ($fscanf(
        cases_file, "%d %d %s %h %h %h\n", advance, count, op, offset, data, expected
    ) == 6) begin
      bus.req      = (op != "N") && (op != "Z");
      bus.we       = (op == "W") || (op == "E");
      bus.addr     = {PAGE_CGEN, offset};
      bus.wdata    = data;
      code.advance = advance[0];
      code.count   = count[2:0];
      core_rst     = (op == "Z");
      #1;

      seen = code.chip;
      if (!code.present) report($sformatf("cycle %0d: present is low", lines));
      if (seen !== expected) begin
        for (int unsigned c = 0; c < NUM_CTX; c++) begin
          if (seen[CODE_W*CHIPS_PER_STEP*c+:CODE_W*CHIPS_PER_STEP] !==
              expected[CODE_W*CHIPS_PER_STEP*c+:CODE_W*CHIPS_PER_STEP]) begin
            report($sformatf(
                   "case line %0d: context %0d chips%s, expected%s",
                   lines + 1,
                   c,
                   chip_text(
                       seen, c
                   ),
                   chip_text(
                       expected, c
                   )
                   ));
          end
        end
      end
      checked_chips++;

      if (read_pending) begin
        if (bus.rdata !== read_expected) begin
          report($sformatf(
                 "case line %0d: read of 0x%03h returned 0x%08h, expected 0x%08h",
                 lines,
                 read_offset,
                 bus.rdata,
                 read_expected
                 ));
        end
        checked_reads++;
      end

      if (bus.req && (bus.err !== ((op == "E") || (op == "F")))) begin
        report($sformatf(
               "case line %0d: %s of 0x%03h answered err %b", lines + 1, op, offset, bus.err));
      end

      read_pending  = (op == "R");
      read_expected = data;
      read_offset   = offset;
      lines++;
      @(posedge clk);
      #1;
    end
    $fclose(cases_file);

    bus.req = 1'b0;
    code.advance = 1'b0;
    if (lines == 0) note_error($sformatf("no case lines in %s", cases_path));
    $display("cgen: %0d cycles, %0d chip checks of %0d contexts, %0d reads", lines, checked_chips,
             NUM_CTX, checked_reads);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first: %s", error_count, first_error);
    $finish;
  end

endmodule
