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
  // Main
  // ==========================================================================
  initial begin
    string dir;
    string name;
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
    if (!$value$plusargs("cases=%s", dir)) dir = "cases";
    list = $fopen({dir, "/cases.txt"}, "r");
    if (list == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s/cases.txt", dir);
    end
    cases = 0;
    while ($fscanf(
        list, "%s", name
    ) == 1) begin
      run_case(dir, name);
      cases++;
    end
    $fclose(list);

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
