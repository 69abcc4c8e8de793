// ============================================================================
// mbp_calu_tb.sv  Load/store paths and ALU datapath testbench
// ============================================================================

module mbp_calu_tb;
  timeunit 1ps; timeprecision 1ps;

  import mbp_pkg::*;
  import mbp_vseq_pkg::*;

  localparam int unsigned PERIOD_PS = 2713;
  localparam int unsigned MAX_STEPS = 80000;
  localparam int unsigned MAX_STORES = 4096;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [31:0] cycle;

  always #(PERIOD_PS / 2) clk = !clk;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 32'd1;
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mbp_bank_if port_a ();
  mbp_bank_if port_b ();
  mbp_bank_if port_s ();
  mbp_code_if code ();

  vstep_t                                    step;
  logic                                      lane_valid;
  vstep_t                                    lane_step;
  step_codes_t                               lane_codes;
  logic        [ALU_LANES-1:0]               lane_mask;
  logic        [ALU_LANES-1:0][SAMPLE_W-1:0] lane_a;
  logic        [SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b;
  vstore_t                                   store;
  logic                                      refused;
  logic        [  ITCM_AW-1:0]               refused_pc;
  logic        [ ALU_ACCS-1:0]               acc_ovf;
  logic        [ ALU_ACCS-1:0]               acc_ovf_clear;

  assign code.present = 1'b0;
  assign code.chip    = '0;

  mbp_vlsu #(
      .LANES(ALU_LANES)
  ) u_vlsu (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .step_i      (step),
      .flush_i     (1'b0),
      .halt_i      (1'b0),
      .port_a      (port_a),
      .port_b      (port_b),
      .port_s      (port_s),
      .code        (code),
      .lane_valid_o(lane_valid),
      .lane_step_o (lane_step),
      .lane_codes_o(lane_codes),
      .lane_mask_o (lane_mask),
      .lane_a_o    (lane_a),
      .lane_b_o    (lane_b),
      .store_i     (store),
      .refused_o   (refused),
      .refused_pc_o(refused_pc),
      .reads_left_o()
  );

  mbp_calu #(
      .LANES(ALU_LANES)
  ) u_calu (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .halt_i         (1'b0),
      .lane_valid_i   (lane_valid),
      .lane_step_i    (lane_step),
      .lane_codes_i   (lane_codes),
      .lane_mask_i    (lane_mask),
      .lane_a_i       (lane_a),
      .lane_b_i       (lane_b),
      .store_o        (store),
      .acc_ovf_clear_i(acc_ovf_clear),
      .acc_ovf_o      (acc_ovf)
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
  // Step table
  // ==========================================================================
  vstep_t      steps          [ MAX_STEPS];
  int unsigned step_cycle     [ MAX_STEPS];
  int unsigned step_count;
  int unsigned step_index;
  int unsigned store_cycle    [MAX_STORES];
  int unsigned store_size     [MAX_STORES];
  int unsigned store_count;
  int unsigned seen_cycle     [MAX_STORES];
  int unsigned seen_size      [MAX_STORES];
  int unsigned seen_count;
  int unsigned exp_ovf;
  int unsigned end_cycle;
  int unsigned errors = 0;
  int unsigned refusals;
  bit          running = 1'b0;

  // The sequencer's decisions, replayed in their cycles
  always_comb begin
    step = '0;
    if (running && step_index < step_count && step_cycle[step_index] == cycle) begin
      step = steps[step_index];
    end
  end

  always @(posedge clk) begin
    if (running && rst_n) begin
      if (step.valid) step_index <= step_index + 1;
      if (port_s.req && seen_count < MAX_STORES) begin
        seen_cycle[seen_count] = cycle;
        seen_size[seen_count]  = port_s.count;
        seen_count++;
      end
      if (refused) refusals++;
    end
  end

  // ==========================================================================
  // Case loading
  // ==========================================================================
  task automatic load_case(input string dir, input string name);
    int          file;
    string       line;
    string       keyword;
    int          fields;
    int unsigned v       [24];

    step_count  = 0;
    store_count = 0;
    end_cycle   = 0;
    u_banks.load({dir, "/", name, ".mem"});
    file = $fopen({dir, "/", name, ".steps"}, "r");
    if (file == 0) begin
      $error("%s: cannot open the step file", name);
      errors++;
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      if ($sscanf(line, "%s", keyword) != 1) continue;
      if (keyword == "step") begin
        fields = $sscanf(
            line,
            "step %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8],
            v[9],
            v[10],
            v[11],
            v[12],
            v[13],
            v[14],
            v[15],
            v[16],
            v[17],
            v[18],
            v[19],
            v[20],
            v[21],
            v[22],
            v[23]
        );
        if (fields != 24 || step_count >= MAX_STEPS) begin
          $error("%s: bad line: %s", name, line);
          errors++;
          continue;
        end
        step_cycle[step_count]       = v[0];
        steps[step_count]            = '0;
        steps[step_count].valid      = 1'b1;
        steps[step_count].pc         = ITCM_AW'(v[1]);
        steps[step_count].op         = 7'(v[2]);
        steps[step_count].mode       = load_mode_e'(v[3]);
        steps[step_count].csrc       = CSRC_INSTR;
        steps[step_count].count      = 3'(v[4]);
        steps[step_count].first      = v[5][0];
        steps[step_count].last       = v[6][0];
        steps[step_count].clear      = v[7][0];
        steps[step_count].use_b      = v[8][0];
        steps[step_count].store      = v[9][0];
        steps[step_count].dump       = v[10][0];
        steps[step_count].dump_open  = v[11][0];
        steps[step_count].dump_acc   = CTX_W'(v[12]);
        steps[step_count].acc_en     = ALU_ACCS'(v[13]);
        steps[step_count].log_c      = 2'(v[14]);
        steps[step_count].shift      = POST_SHIFT_W'(v[15]);
        steps[step_count].code_instr = (ALU_ACCS * CODE_W)'(v[16]);
        steps[step_count].operand    = VOPND_THR_W'(v[17]);
        steps[step_count].bank_a     = v[18][14:12];
        steps[step_count].bank_b     = v[20][14:12];
        steps[step_count].bank_s     = v[22][14:12];
        steps[step_count].desc_a     = make_desc(v[18], v[19]);
        steps[step_count].desc_b     = make_desc(v[20], v[21]);
        steps[step_count].desc_s     = make_desc(v[22], v[23]);
        step_count++;
      end else if (keyword == "store") begin
        fields = $sscanf(line, "store %h %h", v[0], v[1]);
        if (store_count < MAX_STORES) begin
          store_cycle[store_count] = v[0];
          store_size[store_count]  = v[1];
          store_count++;
        end
      end else if (keyword == "ovf") begin
        fields = $sscanf(line, "ovf %h", exp_ovf);
      end else if (keyword == "end") begin
        fields = $sscanf(line, "end %h", end_cycle);
      end else begin
        $error("%s: unknown line: %s", name, line);
        errors++;
      end
    end
    $fclose(file);
    if (end_cycle == 0 || step_count == 0) begin
      $error("%s: step file without steps or end", name);
      errors++;
    end
  endtask

  // ==========================================================================
  // One case
  // ==========================================================================
  task automatic run_case(input string dir, input string name);
    int unsigned errors_before;
    int unsigned mismatches;

    errors_before = errors;
    rst_n         = 1'b0;
    running       = 1'b0;
    step_index    = 0;
    seen_count    = 0;
    refusals      = 0;
    acc_ovf_clear = '1;
    repeat (4) @(posedge clk);
    acc_ovf_clear = '0;
    u_banks.reset_streams();
    load_case(dir, name);
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    while (cycle < end_cycle) @(posedge clk);
    running = 1'b0;

    if (step_index != step_count) begin
      $error("%s: %0d of %0d steps driven", name, step_index, step_count);
      errors++;
    end
    if (seen_count != store_count) begin
      $error("%s: %0d store steps, expected %0d", name, seen_count, store_count);
      errors++;
    end
    for (int i = 0; i < seen_count && i < store_count; i++) begin
      if (seen_cycle[i] != store_cycle[i] || seen_size[i] != store_size[i]) begin
        $error("%s: store step %0d at cycle %0d of %0d results, expected cycle %0d of %0d", name,
               i, seen_cycle[i], seen_size[i], store_cycle[i], store_size[i]);
        errors++;
        break;
      end
    end
    mismatches = u_banks.compare({dir, "/", name, ".exp"}, name);
    errors += (mismatches != 0);
    if (u_banks.step_errors != 0) begin
      errors++;
      u_banks.step_errors = 0;
    end
    if (32'(acc_ovf) != exp_ovf) begin
      $error("%s: overflow flags %02h, expected %02h", name, acc_ovf, exp_ovf);
      errors++;
    end
    if (refusals != 0) begin
      $error("%s: %0d refused steps", name, refusals);
      errors++;
    end
    $display("%-12s %s (%0d steps, %0d stores)", name, (errors == errors_before) ? "pass" : "FAIL",
             step_count, seen_count);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string dir;
    string name;
    int    list;
    int    cases;

    acc_ovf_clear = '0;
    step_count    = 0;
    step_index    = 0;
    if (!$value$plusargs("cases=%s", dir)) dir = "cases";
    list = $fopen({dir, "/cases.txt"}, "r");
    if (list == 0) $fatal(1, "TEST FAILED: cannot open %s/cases.txt", dir);
    cases = 0;
    while ($fscanf(
        list, "%s", name
    ) == 1) begin
      run_case(dir, name);
      cases++;
    end
    $fclose(list);
    if (cases == 0) begin
      $error("no cases ran");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED: %0d cases", cases);
    else $fatal(1, "TEST FAILED: %0d errors in %0d cases", errors, cases);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES * 10) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog, run did not finish");
  end

endmodule
