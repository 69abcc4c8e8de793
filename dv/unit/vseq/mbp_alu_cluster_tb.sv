// ============================================================================
// mbp_alu_cluster_tb.sv  ALU cluster testbench with queue driver
// ============================================================================

module mbp_alu_cluster_tb;
  timeunit 1ps; timeprecision 1ps;

  import mbp_pkg::*;

  localparam int unsigned PERIOD_PS = 2713;
  localparam int unsigned MAX_PUSHES = 1024;
  localparam int unsigned MAX_RETIRES = 1024;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam logic [REG_AW-1:0] VALU_BASE = REG_AW'(PAGE_VALU) << PAGE_AW;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [31:0] cycle;

  always #(PERIOD_PS / 2) clk = !clk;

  // Cycle 0 is the first cycle after the core reset
  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 32'd1;
  end

  // ==========================================================================
  // Interfaces and design under test
  // ==========================================================================
  mbp_vq_if vq ();
  mbp_bank_if port_a ();
  mbp_bank_if port_b ();
  mbp_bank_if port_s ();
  mbp_code_if code ();
  mbp_regbus_if regs ();
  logic irq_fault;

  assign code.present = 1'b0;
  assign code.chip    = '0;

  mbp_alu_cluster dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .vq         (vq),
      .port_a     (port_a),
      .port_b     (port_b),
      .port_s     (port_s),
      .code       (code),
      .regs       (regs),
      .irq_fault_o(irq_fault)
  );

  mbp_tb_bank_model u_banks (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cycle_i(cycle),
      .port_a (port_a),
      .port_b (port_b),
      .port_s (port_s)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  vinstr_t     push_instr     [ MAX_PUSHES];
  int unsigned push_earliest  [ MAX_PUSHES];
  int unsigned push_count;
  int unsigned push_index;
  bit          force_push;

  int unsigned expect_cycle   [MAX_RETIRES];
  int unsigned expect_pc      [MAX_RETIRES];
  int unsigned expect_count;
  int unsigned seen_cycle     [MAX_RETIRES];
  int unsigned seen_pc        [MAX_RETIRES];
  int unsigned seen_count;

  int unsigned exp_faulted;
  int unsigned exp_cause;
  int unsigned exp_fault_pc;
  int unsigned exp_retired;
  int unsigned exp_ovf;
  int unsigned end_cycle;
  int unsigned irq_count;
  int unsigned irq_cycle;
  int unsigned exp_irq_cycle;
  int unsigned errors = 0;
  bit          running = 1'b0;

  // ==========================================================================
  // Queue driver, pushing as the controller does when the queue has room
  // ==========================================================================
  assign vq.push = force_push ||
                   (running && (push_index < push_count) && (cycle >= push_earliest[push_index]) &&
                    !vq.full && !vq.faulted);
  assign vq.instr = force_push ? push_instr[0] : push_instr[push_index];

  always @(posedge clk) begin
    if (running && vq.push && !force_push) push_index <= push_index + 1;
  end

  // ==========================================================================
  // Retire and interrupt recorder
  // ==========================================================================
  always @(posedge clk) begin
    if (running && rst_n) begin
      if (dut.u_vseq.retire_store && seen_count < MAX_RETIRES) begin
        seen_cycle[seen_count] = cycle;
        seen_pc[seen_count]    = 32'(dut.u_vseq.retire_store_pc);
        seen_count++;
      end
      if (dut.u_vseq.retire_update && seen_count < MAX_RETIRES) begin
        seen_cycle[seen_count] = cycle;
        seen_pc[seen_count]    = 32'(dut.u_vseq.retire_update_pc);
        seen_count++;
      end
      if (irq_fault) begin
        if (irq_count == 0) irq_cycle = cycle;
        irq_count++;
        if (vq.faulted !== 1'b1) begin
          $error("fault interrupt in cycle %0d without faulted", cycle);
          errors++;
        end
      end
    end
  end

  // ==========================================================================
  // Register bus
  // ==========================================================================
  task automatic reg_access(input bit write, input logic [PAGE_AW-1:0] offset,
                            input logic [XLEN-1:0] wdata, output logic [XLEN-1:0] rdata,
                            output bit err);
    @(negedge clk);
    regs.req   = 1'b1;
    regs.we    = write;
    regs.host  = 1'b0;
    regs.addr  = VALU_BASE | REG_AW'(offset);
    regs.wdata = wdata;
    #1;
    err = regs.err;
    @(negedge clk);
    regs.req = 1'b0;
    regs.we  = 1'b0;
    rdata    = regs.rdata;
  endtask

  task automatic check_reg(input logic [PAGE_AW-1:0] offset, input logic [XLEN-1:0] expected,
                           input string name);
    logic [XLEN-1:0] value;
    bit              err;
    reg_access(1'b0, offset, '0, value, err);
    if (err || value !== expected) begin
      $error("%s: register %03h reads %08h (err %0d), expected %08h", name, offset, value, err,
             expected);
      errors++;
    end
  endtask

  task automatic write_reg(input logic [PAGE_AW-1:0] offset, input logic [XLEN-1:0] value);
    logic [XLEN-1:0] unused;
    bit              err;
    reg_access(1'b1, offset, value, unused, err);
    if (err) begin
      $error("register %03h write answered err", offset);
      errors++;
    end
  endtask

  task automatic check_reg_err(input logic [PAGE_AW-1:0] offset);
    logic [XLEN-1:0] value;
    bit              err;
    reg_access(1'b0, offset, '0, value, err);
    if (!err) begin
      $error("register offset %03h did not answer err", offset);
      errors++;
    end
  endtask

  // ==========================================================================
  // Case loading
  // ==========================================================================
  task automatic load_case(input string dir, input string name);
    int    file;
    string line;
    string keyword;
    int    fields;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned d;
    int unsigned e;
    int unsigned f;
    int unsigned g;
    int unsigned h;

    push_count   = 0;
    expect_count = 0;
    end_cycle    = 0;
    u_banks.load({dir, "/", name, ".mem"});
    file = $fopen({dir, "/", name, ".ops"}, "r");
    if (file == 0) begin
      $error("%s: cannot open the case file", name);
      errors++;
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      fields = $sscanf(line, "%s", keyword);
      if (fields != 1) continue;
      if (keyword == "owned") begin
        fields = $sscanf(line, "owned %h", a);
        u_banks.owned = a[NUM_BANKS-1:0];
      end else if (keyword == "revoke") begin
        fields = $sscanf(line, "revoke %d %d", a, b);
        u_banks.revoke_cycle[a] = b;
      end else if (keyword == "push") begin
        fields = $sscanf(line, "push %d %d %d %d %d %h %h %h", a, b, c, d, e, f, g, h);
        if (fields != 8 || push_count >= MAX_PUSHES) begin
          $error("%s: bad line: %s", name, line);
          errors++;
        end else begin
          push_earliest[push_count]      = a;
          push_instr[push_count].vclass  = vclass_e'(b);
          push_instr[push_count].func    = 7'(c);
          push_instr[push_count].mods    = 5'(d);
          push_instr[push_count].len     = VLEN_W'(e);
          push_instr[push_count].data    = f;
          push_instr[push_count].operand = g;
          push_instr[push_count].pc      = ITCM_AW'(h);
          push_count++;
        end
      end else if (keyword == "retire") begin
        fields = $sscanf(line, "retire %d %h", a, b);
        expect_cycle[expect_count] = a;
        expect_pc[expect_count]    = b;
        expect_count++;
      end else if (keyword == "status") begin
        fields = $sscanf(
            line,
            "status %d %d %h %d %h %d",
            exp_faulted,
            exp_cause,
            exp_fault_pc,
            exp_retired,
            exp_ovf,
            exp_irq_cycle
        );
      end else if (keyword == "end") begin
        fields = $sscanf(line, "end %d", end_cycle);
      end else begin
        $error("%s: unknown line: %s", name, line);
        errors++;
      end
    end
    $fclose(file);
    if (end_cycle == 0) begin
      $error("%s: case file has no end line", name);
      errors++;
    end
  endtask

  // ==========================================================================
  // One case
  // ==========================================================================
  task automatic run_case(input string dir, input string name);
    int unsigned errors_before;
    int unsigned mismatches;
    logic [XLEN-1:0] status;

    errors_before = errors;
    rst_n         = 1'b0;
    running       = 1'b0;
    force_push    = 1'b0;
    push_index    = 0;
    seen_count    = 0;
    irq_count     = 0;
    repeat (4) @(posedge clk);
    u_banks.reset_streams();
    load_case(dir, name);
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    while (cycle < end_cycle) @(posedge clk);
    running = 1'b0;

    // Retire cycles
    if (seen_count != expect_count) begin
      $error("%s: %0d retires, expected %0d", name, seen_count, expect_count);
      errors++;
    end
    for (int i = 0; i < seen_count && i < expect_count; i++) begin
      if (seen_cycle[i] != expect_cycle[i] || seen_pc[i] != expect_pc[i]) begin
        $error("%s: retire %0d at cycle %0d pc %0h, expected cycle %0d pc %0h", name, i,
               seen_cycle[i], seen_pc[i], expect_cycle[i], expect_pc[i]);
        errors++;
        break;
      end
    end
    if (push_index != push_count && !exp_faulted) begin
      $error("%s: %0d of %0d instructions pushed", name, push_index, push_count);
      errors++;
    end

    // Memory and registers
    mismatches = u_banks.compare({dir, "/", name, ".exp"}, name);
    errors += (mismatches != 0);
    if (u_banks.step_errors != 0) begin
      errors++;
      u_banks.step_errors = 0;
    end
    status = '0;
    status[VSEQ_STATUS_FAULT] = exp_faulted[0];
    status[VSEQ_STATUS_CAUSE_LSB+:2] = exp_cause[1:0];
    check_reg(VSEQ_STATUS, status, name);
    check_reg(VSEQ_FAULT_PC, exp_fault_pc, name);
    check_reg(VSEQ_RETIRED, exp_retired, name);
    check_reg(VSEQ_ACC_OVF, exp_ovf, name);
    if (irq_count != exp_faulted) begin
      $error("%s: %0d fault interrupts, expected %0d", name, irq_count, exp_faulted);
      errors++;
    end else if (irq_count != 0 && irq_cycle != exp_irq_cycle) begin
      $error("%s: fault visible in cycle %0d, expected %0d", name, irq_cycle, exp_irq_cycle);
      errors++;
    end

    // A faulted queue takes no push, and CLEAR ends the fault
    if (exp_faulted != 0) begin
      @(negedge clk);
      force_push = 1'b1;
      @(negedge clk);
      force_push = 1'b0;
      check_reg(VSEQ_STATUS, status, name);
      write_reg(VSEQ_CTRL, 32'h1);
      check_reg(VSEQ_STATUS, '0, name);
      check_reg(VSEQ_FAULT_PC, '0, name);
    end

    // Overflow flags clear by writing ones
    if (exp_ovf != 0) begin
      write_reg(VSEQ_ACC_OVF, exp_ovf);
      check_reg(VSEQ_ACC_OVF, '0, name);
    end

    $display("%-16s %s (%0d retires, %0d cycles)", name,
             (errors == errors_before) ? "pass" : "FAIL", seen_count, end_cycle);
  endtask

  // ==========================================================================
  // Directed test vseq_cex_1
  // ==========================================================================
  localparam int unsigned WORDS = NUM_BANKS * BANK_SAMPLES;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

  bit          cex_watch = 1'b0;
  int unsigned cex_fault_cycle;
  int unsigned cex_last_read;
  int unsigned cex_reads_sent;
  int unsigned cex_reads_dropped;
  int unsigned cex_faulted_from;
  int unsigned cex_cleared_from;
  int unsigned cex_clear_cycle;

  function automatic vinstr_t config_write(input int unsigned pc, input vcfg_e index,
                                           input logic [XLEN-1:0] data);
    vinstr_t instr;
    instr        = '0;
    instr.pc     = ITCM_AW'(pc);
    instr.vclass = VCLASS_CFG;
    instr.func   = 7'(index);
    instr.data   = data;
    return instr;
  endfunction

  function automatic vinstr_t vector_op(input int unsigned pc, input alu_op_e func,
                                        input load_mode_e mode, input int unsigned length,
                                        input logic [XLEN-1:0] operand);
    vinstr_t instr;
    instr         = '0;
    instr.pc      = ITCM_AW'(pc);
    instr.vclass  = VCLASS_OP;
    instr.func    = 7'(func);
    instr.mods    = 5'(mode);
    instr.len     = VLEN_W'(length);
    instr.operand = operand;
    return instr;
  endfunction

  // Linear stream of stride 1
  function automatic logic [XLEN-1:0] linear_stream(input int unsigned bank,
                                                    input int unsigned offset);
    return XLEN'(offset) | (XLEN'(bank) << DESC0_BANK_LSB) | (XLEN'(1) << DESC0_STRIDE_LSB);
  endfunction

  // Port and fault events of the cycle ending at this edge
  always @(posedge clk) begin
    if (cex_watch && rst_n) begin
      if (cex_fault_cycle == NEVER) begin
        if (port_a.refused || port_b.refused) cex_fault_cycle = cycle;
        if (port_a.req || port_b.req) cex_last_read = cycle;
        if (port_a.req) cex_reads_sent++;
      end
      if (vq.faulted && port_a.rvalid) cex_reads_dropped++;
      if (vq.faulted && cex_faulted_from == NEVER) cex_faulted_from = cycle;
      if (!vq.faulted && cex_faulted_from != NEVER && cex_cleared_from == NEVER) begin
        cex_cleared_from = cycle;
      end
    end
  end

  // An ADD reads bank 1 through A, which is owned, and bank 0 through B, which
  // is free. Its first B step is refused while its A reads are still in
  // flight. CLEAR is written in the first cycle that shows the fault, bank 2
  // is claimed at the same time, and a copy (THR with T = 0) of bank 2 then
  // runs into bank 5. The copy must hold bank 2 data only.
  task automatic run_vseq_cex_1();
    localparam int unsigned ADD_PC = 32'h10c;
    localparam int unsigned COPY_PC = 32'h118;
    localparam int unsigned COPY_FROM = 64;
    localparam int unsigned COPY_TO = 128;
    localparam int unsigned COPY_LENGTH = 16;

    logic        [SAMPLE_W-1:0] expected      [WORDS];
    int unsigned                errors_before;
    int unsigned                mismatches;
    int unsigned                clear_due;

    errors_before = errors;
    rst_n         = 1'b0;
    running       = 1'b0;
    force_push    = 1'b0;
    push_index    = 0;
    seen_count    = 0;
    irq_count     = 0;
    repeat (4) @(posedge clk);
    u_banks.reset_streams();

    // Banks and expected contents
    for (int unsigned w = 0; w < WORDS; w++) begin
      u_banks.mem[w] = {4'(w / BANK_SAMPLES), 4'hc, 12'h0, 12'(w % BANK_SAMPLES)};
      expected[w]    = u_banks.mem[w];
    end
    for (int unsigned n = 0; n < COPY_LENGTH; n++) begin
      expected[5*BANK_SAMPLES+COPY_TO+n] = u_banks.mem[2*BANK_SAMPLES+COPY_FROM+n];
    end
    u_banks.owned = 8'b1111_1010;

    // The copy waits in the list until the fault is cleared
    push_instr[0] = config_write(32'h100, VCFG_DESC_A0, linear_stream(1, 0));
    push_instr[1] = config_write(32'h104, VCFG_DESC_B0, linear_stream(0, 0));
    push_instr[2] = config_write(32'h108, VCFG_DESC_S0, linear_stream(3, 0));
    push_instr[3] = vector_op(ADD_PC, ALU_ADD, LOAD_OPND, 12, '0);
    push_instr[4] = config_write(32'h110, VCFG_DESC_A0, linear_stream(2, COPY_FROM));
    push_instr[5] = config_write(32'h114, VCFG_DESC_S0, linear_stream(5, COPY_TO));
    push_instr[6] = vector_op(COPY_PC, ALU_THR, LOAD_ONE, COPY_LENGTH, '0);
    for (int i = 0; i < 7; i++) push_earliest[i] = 0;
    push_count        = 4;
    cex_fault_cycle   = NEVER;
    cex_last_read     = NEVER;
    cex_reads_sent    = 0;
    cex_reads_dropped = 0;
    cex_faulted_from  = NEVER;
    cex_cleared_from  = NEVER;
    cex_clear_cycle   = NEVER;
    cex_watch         = 1'b1;

    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    // CLEAR and the claim in the first cycle with the fault visible
    while (vq.faulted !== 1'b1 && cycle < 200) @(negedge clk);
    cex_clear_cycle  = cycle;
    regs.req         = 1'b1;
    regs.we          = 1'b1;
    regs.addr        = VALU_BASE | REG_AW'(VSEQ_CTRL);
    regs.wdata       = XLEN'(1) << VSEQ_CTRL_CLEAR;
    u_banks.owned[2] = 1'b1;
    push_count       = 7;
    @(negedge clk);
    regs.req = 1'b0;
    regs.we  = 1'b0;

    while (cycle < cex_clear_cycle + 100) @(posedge clk);
    running   = 1'b0;
    cex_watch = 1'b0;

    // Fault and CLEAR timing
    clear_due = cex_last_read + BANK_READ_LATENCY + 1;
    if (cex_clear_cycle + 1 > clear_due) clear_due = cex_clear_cycle + 1;
    if (cex_fault_cycle == NEVER || cex_faulted_from != cex_fault_cycle + 1) begin
      $error("vseq_cex_1: refusal in cycle %0d, fault visible from %0d", cex_fault_cycle,
             cex_faulted_from);
      errors++;
    end
    if (cex_last_read != cex_fault_cycle) begin
      $error("vseq_cex_1: last read presented in cycle %0d, expected the fault cycle %0d",
             cex_last_read, cex_fault_cycle);
      errors++;
    end
    if (cex_clear_cycle != cex_faulted_from) begin
      $error("vseq_cex_1: CLEAR written in cycle %0d, fault visible from %0d", cex_clear_cycle,
             cex_faulted_from);
      errors++;
    end
    if (cex_cleared_from != clear_due) begin
      $error("vseq_cex_1: fault cleared from cycle %0d, expected %0d (reads presented up to %0d)",
             cex_cleared_from, clear_due, cex_last_read);
      errors++;
    end
    if (cex_reads_dropped == 0 || cex_reads_dropped != cex_reads_sent) begin
      $error("vseq_cex_1: %0d A reads returned while faulted, %0d presented by the fault",
             cex_reads_dropped, cex_reads_sent);
      errors++;
    end
    if (irq_count != 1) begin
      $error("vseq_cex_1: %0d fault interrupts, expected 1", irq_count);
      errors++;
    end
    if (push_index != 7) begin
      $error("vseq_cex_1: %0d of 7 instructions pushed", push_index);
      errors++;
    end

    // Only the copy retires, and it holds bank 2 data alone
    if (seen_count != 1 || seen_pc[0] != COPY_PC) begin
      $error("vseq_cex_1: %0d retires, first pc %0h, expected the copy at %0h", seen_count,
             seen_pc[0], COPY_PC);
      errors++;
    end
    mismatches = 0;
    for (int unsigned w = 0; w < WORDS; w++) begin
      if (u_banks.mem[w] !== expected[w]) begin
        if (mismatches < 8) begin
          $error("vseq_cex_1: bank %0d offset %0d holds %08h, expected %08h", w / BANK_SAMPLES,
                 w % BANK_SAMPLES, u_banks.mem[w], expected[w]);
        end
        mismatches++;
      end
    end
    errors += (mismatches != 0);
    if (u_banks.step_errors != 0) begin
      errors++;
      u_banks.step_errors = 0;
    end
    check_reg(VSEQ_STATUS, '0, "vseq_cex_1");
    check_reg(VSEQ_RETIRED, 32'd1, "vseq_cex_1");

    $display("%-16s %s (fault in cycle %0d, reads up to %0d, CLEAR in %0d, cleared from %0d)",
             "vseq_cex_1", (errors == errors_before) ? "pass" : "FAIL", cex_fault_cycle,
             cex_last_read, cex_clear_cycle, cex_cleared_from);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string dir;
    string name;
    string test;
    int    list;
    int    cases;

    regs.req   = 1'b0;
    regs.we    = 1'b0;
    regs.host  = 1'b0;
    regs.addr  = '0;
    regs.wdata = '0;
    force_push = 1'b0;
    push_count = 0;
    push_index = 0;
    cases = 0;
    if (!$value$plusargs("test=%s", test)) test = "cases";
    if (test == "vseq_cex_1") begin
      run_vseq_cex_1();
      cases++;
    end else if (test == "cases") begin
      if (!$value$plusargs("cases=%s", dir)) dir = "cases";
      list = $fopen({dir, "/cases.txt"}, "r");
      if (list == 0) begin
        $fatal(1, "TEST FAILED: cannot open %s/cases.txt", dir);
      end
      while ($fscanf(
          list, "%s", name
      ) == 1) begin
        run_case(dir, name);
        cases++;
      end
      $fclose(list);
    end else begin
      $fatal(1, "TEST FAILED: unknown test %s", test);
    end

    check_reg_err(12'h014);
    check_reg_err(12'h002);
    check_reg_err(12'h020);

    if (cases == 0) begin
      $error("no cases ran");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED: %0d cases", cases);
    else $fatal(1, "TEST FAILED: %0d errors in %0d cases", errors, cases);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES * 30) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog, run did not finish");
  end

endmodule
