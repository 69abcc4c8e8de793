// ============================================================================
// tb_mbp_dfe.sv  Front-end channel testbench against a direct-form filter
// ============================================================================

module tb_mbp_dfe;
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;

  localparam int unsigned MAX_INPUTS = 4096;
  localparam int unsigned LATENCY = 11;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Channel under test
  // ==========================================================================
  dfe_cfg_t                  cfg;
  coef_set_t                 coefs;
  logic                      count_lo_we;
  logic                      count_hi_we;
  logic      [     XLEN-1:0] count_wdata;
  index_t                    count;
  logic      [ SAMPLE_W-1:0] tdata;
  logic                      tvalid;
  logic                      tready;
  logic                      stored;
  index_t                    stored_index;
  index_t                    next_index;
  index_t                    guard_index;
  logic                      running;
  logic                      overrun;
  index_t                    lost_index;
  logic                      request;
  logic      [   BANK_W-1:0] request_bank;
  logic      [RS_WORD_W-1:0] time_int;
  logic      [RS_WORD_W-1:0] time_frac;

  logic                      yield_store;

  mbp_own_if own ();
  mbp_bank_if port ();

  assign own.refused  = '0;
  assign port.rvalid  = 1'b0;
  assign port.rcount  = '0;
  assign port.rdata   = '0;
  assign port.refused = 1'b0;

  mbp_dfe_chan u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .coefs_i       (coefs),
      .count_lo_we_i (count_lo_we),
      .count_hi_we_i (count_hi_we),
      .count_wdata_i (count_wdata),
      .count_o       (count),
      .tdata_i       (tdata),
      .tvalid_i      (tvalid),
      .tready_o      (tready),
      .own           (own),
      .port          (port),
      .request_o     (request),
      .request_bank_o(request_bank),
      .yield_i       (yield_store),
      .stored_o      (stored),
      .stored_index_o(stored_index),
      .next_index_o  (next_index),
      .guard_index_o (guard_index),
      .running_o     (running),
      .overrun_o     (overrun),
      .lost_index_o  (lost_index),
      .time_int_o    (time_int),
      .time_frac_o   (time_frac)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  int unsigned                error_count;
  int unsigned                checked;
  longint                     cycle;
  logic        [SAMPLE_W-1:0] inputs        [MAX_INPUTS];
  longint                     beat_cycle    [MAX_INPUTS];
  int unsigned                input_count;
  int unsigned                output_count;
  longint                     filter_free;
  longint                     last_present;
  longint                     expect_present[MAX_INPUTS];
  index_t                     first_index;
  bit                         check_timing;
  int unsigned                overrun_count;
  index_t                     first_lost;
  int unsigned                arrived_count;
  index_t                     waiting       [         $];

  function automatic logic [IQ_W-1:0] reference_part(input int unsigned k, input bit upper);
    longint sum;
    longint floor_part;
    longint remainder;
    int unsigned taps;
    int unsigned decim;
    taps  = cfg.taps;
    decim = 1 << cfg.decim_log2;
    sum   = 0;
    for (int t = 0; t < taps; t++) begin
      int coef_index;
      int j;
      logic signed [IQ_W-1:0] part;
      logic signed [FIR_COEF_W-1:0] coef;
      coef_index = (t < (taps + 1) / 2) ? t : taps - 1 - t;
      coef = coefs[coef_index];
      j = k * decim - t;
      if (j >= 0) begin
        part = upper ? inputs[j][SAMPLE_W-1-:IQ_W] : inputs[j][IQ_W-1:0];
        sum += longint'(coef) * longint'(part);
      end
    end
    floor_part = sum >>> FRAC_W;
    remainder  = sum - (floor_part <<< FRAC_W);
    if (remainder > (1 << (FRAC_W - 1)) || (remainder == (1 << (FRAC_W - 1)) && floor_part[0])) begin
      floor_part++;
    end
    if (floor_part > 32767) floor_part = 32767;
    if (floor_part < -32768) floor_part = -32768;
    return floor_part[IQ_W-1:0];
  endfunction

  task automatic fail(input string message);
    error_count++;
    if (error_count < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Accepted beats and the filter's take cycles
  always @(posedge clk) begin
    if (rst_n && tvalid && tready && !u_dut.in_full) begin
      longint take;
      int unsigned decim;
      decim = 1 << cfg.decim_log2;
      inputs[input_count] = tdata;
      beat_cycle[input_count] = cycle;
      take = (cycle + 1 > filter_free) ? cycle + 1 : filter_free;
      if (input_count % decim == 0) begin
        filter_free = take + 6;
        expect_present[input_count/decim] = take + LATENCY - 1;
      end else begin
        filter_free = take + 1;
      end
      input_count++;
    end
  end

  // Buffer writes
  always @(posedge clk) begin
    if (rst_n && port.req) begin
      int unsigned k;
      logic [SAMPLE_W-1:0] expected;
      index_t index;
      int unsigned seg_len;
      longint due;
      index = u_dut.candidate.index;
      k = int'(index - first_index);
      seg_len = 1 << cfg.seg_log2;
      expected = {reference_part(k, 1'b1), reference_part(k, 1'b0)};
      due = (expect_present[k] > last_present + 1) ? expect_present[k] : last_present + 1;
      if (port.wdata[0] !== expected) begin
        fail($sformatf("output %0d data %h, expected %h", k, port.wdata[0], expected));
      end
      if (check_timing && cycle != due) begin
        fail($sformatf("output %0d presented in cycle %0d, expected %0d", k, cycle, due));
      end
      if (port.bank != (index[cfg.seg_log2] ? cfg.second_bank : cfg.first_bank)) begin
        fail($sformatf("output %0d bank %0d", k, port.bank));
      end
      if (port.desc.offset != OFFSET_W'(cfg.base + (index % seg_len))) begin
        fail($sformatf("output %0d offset %0d", k, port.desc.offset));
      end
      if (!port.open || !port.write || port.count != 3'd1) begin
        fail($sformatf("output %0d is not a one-sample opening write", k));
      end
      last_present = cycle;
      output_count++;
      checked++;
    end
    if (rst_n && stored && stored_index != next_index) begin
      fail("next index differs from the stored index");
    end
    if (rst_n && cfg.reset && port.req) begin
      fail("step presented in channel reset");
    end
    if (rst_n && overrun) begin
      overrun_count++;
      if (overrun_count == 1) first_lost = lost_index;
    end
  end

  // ==========================================================================
  // Trigger indices
  // ==========================================================================

  // Outputs reach the output stage in their expected present cycles, wait
  // there in index order, and the ninth waiting one is lost. The next index
  // is the oldest waiting output, and the guard index passes over them. In
  // a store cycle both are the stored index, unless outputs still wait, which
  // the guard index keeps passed. A reset clears the queue at its first edge.
  always @(posedge clk) begin
    if (rst_n) begin
      index_t passed;
      index_t expected_next;
      index_t expected_guard;
      passed = cfg.reset ? count : first_index + index_t'(arrived_count);
      expected_next = stored ? stored_index : cfg.reset ? count
          : (waiting.size() > 0) ? waiting[0] : passed;
      expected_guard = (stored && waiting.size() == 0) ? stored_index : passed;
      if (next_index != expected_next) begin
        fail($sformatf("next index %0h, expected %0h", next_index, expected_next));
      end
      if (guard_index != expected_guard) begin
        fail($sformatf("guard index %0h, expected %0h", guard_index, expected_guard));
      end
    end
    if (rst_n && cfg.reset) begin
      waiting.delete();
    end else if (rst_n) begin
      if (arrived_count < output_limit() && cycle == expect_present[arrived_count]) begin
        if (waiting.size() < 8) begin
          waiting.push_back(first_index + index_t'(arrived_count));
        end
        arrived_count++;
      end
      if (port.req) begin
        if (waiting.size() == 0) begin
          fail("step without a waiting output");
        end else begin
          if (u_dut.candidate.index != waiting[0]) begin
            fail($sformatf(
                 "step of index %0h, oldest waiting %0h", u_dut.candidate.index, waiting[0]));
          end
          void'(waiting.pop_front());
        end
      end
    end
  end

  function automatic int unsigned output_limit();
    return (input_count + (1 << cfg.decim_log2) - 1) >> cfg.decim_log2;
  endfunction

  // ==========================================================================
  // Ownership changes
  // ==========================================================================

  // A command decided in cycle m shows as pending in m+1 and takes effect in
  // m+2, as the crossbar applies it
  bit                  toggle_owners;
  bit                  command_q;
  logic   [BANK_W-1:0] command_bank_q;
  owner_e              command_owner_q;
  owner_e              fe_next_owner;

  always @(posedge clk) begin
    #0.5;
    if (own.pending != '0) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (own.pending[b]) own.owner[b] = own.pending_owner;
      end
    end
    own.pending = '0;
    own.pending_owner = OWNER_NONE;
    if (command_q) begin
      own.pending[command_bank_q] = 1'b1;
      own.pending_owner = command_owner_q;
    end
    command_q = 1'b0;
    if (toggle_owners && own.pending == '0 && $urandom_range(0, 3) == 0) begin
      // A bank taken away is handed back by the next command, so the gaps stay
      // short of an overrun
      if (own.owner[cfg.first_bank] != OWNER_FE) command_bank_q = cfg.first_bank;
      else if (own.owner[cfg.second_bank] != OWNER_FE) command_bank_q = cfg.second_bank;
      else command_bank_q = ($urandom_range(0, 1) == 0) ? cfg.first_bank : cfg.second_bank;
      command_owner_q = (own.owner[command_bank_q] == OWNER_FE) ? OWNER_ALU : OWNER_FE;
      command_q = 1'b1;
    end
  end

  // An output that waits while its bank is the front end's in the entry
  // cycle must be presented
  always @(posedge clk) begin
    if (rst_n && !u_dut.out_empty) begin
      fe_next_owner = own.pending[u_dut.out_head.bank] ? own.pending_owner
                                                       : own.owner[u_dut.out_head.bank];
      if (fe_next_owner == OWNER_FE && !port.req && !yield_store) begin
        fail("waiting output not presented into an owned bank");
      end
      if (fe_next_owner != OWNER_FE && port.req) begin
        fail("output presented into a bank the front end will not hold");
      end
    end
  end

  // ==========================================================================
  // Store order
  // ==========================================================================

  // A lower channel on the same bank takes the cycle, so a request that
  // yields stays waiting. The yield is random while the owners toggle.
  bit toggle_yield;

  always @(posedge clk) begin
    if (rst_n && port.req && (!request || yield_store || request_bank != port.bank)) begin
      fail("step without its own request or while yielding");
    end
    if (rst_n && request && !yield_store && !port.req) begin
      fail("request not stepped");
    end
  end

  always @(posedge clk) begin
    #0.5;
    yield_store = toggle_yield && ($urandom_range(0, 2) == 0);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Inputs change half a cycle after the edge, away from the flops
  task automatic tick();
    @(posedge clk);
    #0.5;
  endtask

  task automatic run_case(input int unsigned taps, input int unsigned decim_log2,
                          input int unsigned outputs, input int unsigned gap_max,
                          input bit full_scale, input int unsigned burst = 1,
                          input bit half_gain = 1'b0);
    cfg.reset  = 1'b1;
    cfg.enable = 1'b0;
    repeat (20) tick();
    cfg.taps = TAPS_W'(taps);
    cfg.decim_log2 = DECIM_W'(decim_log2);
    cfg.first_bank = BANK_W'($urandom_range(0, 7));
    cfg.second_bank = BANK_W'($urandom_range(0, 7));
    cfg.seg_log2 = SEG_W'($urandom_range(6, 12));
    cfg.base = OFFSET_W'($urandom_range(0, 4095)) & ~((OFFSET_W'(1) << cfg.seg_log2) - 1'b1);
    for (int c = 0; c < NUM_COEFS; c++) begin
      coefs[c] = full_scale ? FIR_COEF_W'($urandom()) : FIR_COEF_W'($urandom_range(0, 4095) - 2048);
      if (half_gain) coefs[c] = FIR_COEF_W'(1 << (FRAC_W - 1));
    end
    first_index = {$urandom(), $urandom()};
    first_index = index_t'(first_index);
    count_wdata = first_index[31:0];
    count_lo_we = 1'b1;
    tick();
    count_lo_we = 1'b0;
    count_wdata = 32'(first_index[SAMPLE_INDEX_W-1:32]);
    count_hi_we = 1'b1;
    tick();
    count_hi_we = 1'b0;
    input_count = 0;
    arrived_count = 0;
    output_count = 0;
    overrun_count = 0;
    filter_free = 0;
    last_present = 0;
    cfg.reset = 1'b0;
    cfg.enable = 1'b1;
    while (input_count < outputs << decim_log2) begin
      repeat (burst) begin
        tdata  = $urandom();
        tvalid = 1'b1;
        tick();
      end
      tvalid = 1'b0;
      repeat ($urandom_range(5, gap_max) * burst) tick();
    end
    repeat (40) tick();
    if (output_count != outputs) begin
      fail($sformatf("%0d outputs written, expected %0d", output_count, outputs));
    end
    if (count != first_index + index_t'(outputs)) begin
      fail("sample counter");
    end
    if (overrun_count != 0) begin
      fail("unexpected overrun");
    end
  endtask

  // Six back-to-back beats at decimation 1: the sixth finds the input FIFO full
  // and is charged to output 5, the first completed after it
  task automatic input_overrun_case();
    run_case(8, 0, 10, 8, 1'b0);
    cfg.reset = 1'b1;
    tick();
    count_wdata = first_index[31:0];
    count_lo_we = 1'b1;
    tick();
    count_lo_we = 1'b0;
    input_count = 0;
    arrived_count = 0;
    output_count = 0;
    overrun_count = 0;
    filter_free = 0;
    last_present = 0;
    cfg.reset = 1'b0;
    repeat (6) begin
      tdata  = $urandom();
      tvalid = 1'b1;
      tick();
    end
    tvalid = 1'b0;
    repeat (60) tick();
    if (overrun_count != 1 || first_lost != first_index + 5) begin
      fail($sformatf(
           "input overrun: %0d overruns, lost index %0d", overrun_count, first_lost - first_index));
    end
    if (output_count != 5) begin
      fail($sformatf("input overrun: %0d outputs", output_count));
    end
  endtask

  // A reset in mid-stream drops every output still in the channel
  task automatic reset_midstream_case(input int unsigned delay);
    run_case(16, 0, 5, 8, 1'b0);
    check_timing = 1'b0;
    repeat (20) begin
      tdata  = $urandom();
      tvalid = 1'b1;
      tick();
      tvalid = 1'b0;
      repeat (5) tick();
    end
    repeat (delay) tick();
    cfg.reset = 1'b1;
    repeat (20) tick();
    check_timing = 1'b1;
  endtask

  // Without ownership eight outputs wait, the ninth and tenth are lost
  task automatic output_overrun_case();
    run_case(8, 0, 10, 8, 1'b0);
    cfg.reset = 1'b1;
    tick();
    count_wdata = first_index[31:0];
    count_lo_we = 1'b1;
    tick();
    count_lo_we   = 1'b0;
    input_count   = 0;
    arrived_count = 0;
    output_count  = 0;
    overrun_count = 0;
    filter_free   = 0;
    last_present  = 0;
    check_timing  = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      own.owner[b] = OWNER_NONE;
    end
    cfg.reset = 1'b0;
    repeat (12) begin
      tdata  = $urandom();
      tvalid = 1'b1;
      tick();
      tvalid = 1'b0;
      repeat (5) tick();
    end
    repeat (20) tick();
    for (int b = 0; b < NUM_BANKS; b++) begin
      own.owner[b] = OWNER_FE;
    end
    repeat (40) tick();
    check_timing = 1'b1;
    if (overrun_count != 4 || first_lost != first_index + 8) begin
      fail($sformatf(
           "output overrun: %0d overruns, lost index %0d", overrun_count, first_lost - first_index
           ));
    end
    if (output_count != 8) begin
      fail($sformatf("output overrun: %0d outputs", output_count));
    end
  endtask

  initial begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      own.owner[b] = OWNER_FE;
    end
    own.pending = '0;
    own.pending_owner = OWNER_NONE;
    toggle_owners = 1'b0;
    toggle_yield = 1'b0;
    yield_store = 1'b0;
    command_q = 1'b0;
    error_count = 0;
    checked = 0;
    check_timing = 1'b1;
    cfg = '0;
    cfg.reset = 1'b1;
    coefs = '0;
    count_lo_we = 1'b0;
    count_hi_we = 1'b0;
    count_wdata = '0;
    tvalid = 1'b0;
    tdata = '0;
    rst_n = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;
    run_case(32, 0, 200, 8, 1'b0);
    run_case(31, 0, 200, 8, 1'b1);
    run_case(64, 1, 200, 8, 1'b0);
    run_case(63, 2, 100, 8, 1'b1);
    run_case(64, 3, 60, 8, 1'b1);
    run_case(1, 0, 50, 8, 1'b1);

    // A single tap of one half puts every odd input on a rounding tie
    run_case(1, 0, 200, 8, 1'b0, 1, 1'b1);
    run_case(2, 1, 100, 8, 1'b0, 1, 1'b1);
    run_case(7, 1, 100, 12, 1'b0);
    run_case(32, 0, 90, 8, 1'b0, 3);
    run_case(64, 1, 90, 8, 1'b1, 4);
    for (int delay = 0; delay < 12; delay++) begin
      reset_midstream_case(delay);
    end
    input_overrun_case();
    output_overrun_case();
    check_timing  = 1'b0;
    toggle_owners = 1'b1;
    toggle_yield  = 1'b1;
    run_case(32, 0, 300, 10, 1'b0);
    run_case(64, 1, 150, 10, 1'b1);
    toggle_owners = 1'b0;
    toggle_yield  = 1'b0;
    repeat (4) tick();
    for (int b = 0; b < NUM_BANKS; b++) begin
      own.owner[b] = OWNER_FE;
    end
    check_timing = 1'b1;
    error_count += mbp_tb_pkg::error_count;
    if (error_count == 0 && checked > 0) begin
      $display("TEST PASSED (%0d outputs)", checked);
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
