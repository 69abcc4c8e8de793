// ============================================================================
// tb_mbp_dma.sv  Unit testbench of the descriptor DMA
// ============================================================================

module tb_mbp_dma;
  import mbp_pkg::*;
  import mbp_tb_pkg::*;

  // ==========================================================================
  // Memory layout of the tests
  // ==========================================================================
  localparam logic [31:0] DESC_BASE = 32'h0010_0000;
  localparam logic [31:0] DATA_BASE = 32'h0020_0000;
  localparam int unsigned DATA_ROWS = 8192;
  localparam int unsigned BANK_ROWS = BANK_SAMPLES / SUBBLOCKS;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned IDLE_TIMEOUT = 400_000;

  typedef struct {
    logic [31:0] addr;
    logic [31:0] sys;
    int unsigned bank;
    int unsigned offset;
    int unsigned rows;
    bit          save;
    bit          irq;
    bit          last;
  } tb_desc_t;

  // ==========================================================================
  // Clock, reset and buses
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  mbp_tb_clkrst u_clkrst (
      .clk_o  (clk),
      .rst_no (rst_n),
      .cycle_o(cycle)
  );

  mbp_watchdog #(
      .DEFAULT_MAX_CYCLES(20_000_000)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  mbp_regbus_if reg_bus ();
  mbp_bank_if bank_port ();
  mbp_own_if own ();

  logic [AXI_IDW-1:0] awid;
  logic [ AXI_AW-1:0] awaddr;
  logic [        7:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic               awvalid;
  logic               awready;
  logic [ AXI_DW-1:0] wdata;
  logic [       15:0] wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;
  logic [AXI_IDW-1:0] bid;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready;
  logic [AXI_IDW-1:0] arid;
  logic [ AXI_AW-1:0] araddr;
  logic [        7:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic [        3:0] arcache;
  logic [        2:0] arprot;
  logic               arvalid;
  logic               arready;
  logic [AXI_IDW-1:0] rid;
  logic [ AXI_DW-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready;
  logic               busy;
  logic               irq_done;
  logic               irq_error;

  // ==========================================================================
  // Design and models
  // ==========================================================================
  mbp_dma u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .reg_bus        (reg_bus.slave),
      .bank_port      (bank_port.port),
      .own            (own.user),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .busy_o         (busy),
      .irq_done_o     (irq_done),
      .irq_error_o    (irq_error)
  );

  mbp_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  mbp_dma_tb_bank u_bank (
      .clk_i (clk),
      .rst_ni(rst_n),
      .port  (bank_port.bank_side),
      .own   (own.xbar)
  );

  // ==========================================================================
  // Interrupt pulses
  // ==========================================================================
  int unsigned done_pulses = 0;
  int unsigned error_pulses = 0;
  logic        busy_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (irq_done) done_pulses++;
      if (irq_error) begin
        error_pulses++;
        if (busy || !busy_q)
          note_error($sformatf("DMA_ERROR pulse at cycle %0d is not in the first idle cycle", cycle
                     ));
      end
      busy_q <= busy;
    end
  end

  // ==========================================================================
  // Bank steps and data bursts
  // ==========================================================================
  int unsigned     steps_presented = 0;
  longint unsigned last_step_cycle = 0;
  int unsigned     data_reads = 0;
  longint unsigned first_data_read_cycle = 0;
  longint unsigned last_read_beat_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bank_port.req) begin
        steps_presented++;
        last_step_cycle = cycle;
      end
      if (arvalid && arready && araddr >= DATA_BASE) begin
        if (data_reads == 0) first_data_read_cycle = cycle;
        data_reads++;
      end
      if (rvalid && rready && rlast) last_read_beat_cycle = cycle;
    end
  end

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  logic [31:0] random_state = 32'h1234_5678;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + next_random() % (high - low + 1);
  endfunction

  // ==========================================================================
  // Register bus
  // ==========================================================================
  initial begin
    reg_bus.req   = 1'b0;
    reg_bus.we    = 1'b0;
    reg_bus.host  = 1'b1;
    reg_bus.addr  = '0;
    reg_bus.wdata = '0;
  end

  task automatic reg_access(input bit write, input logic [PAGE_AW-1:0] offset,
                            input logic [31:0] value, output logic [31:0] data, output bit err);
    @(posedge clk);
    reg_bus.req   <= 1'b1;
    reg_bus.we    <= write;
    reg_bus.addr  <= {PAGE_DMA, offset};
    reg_bus.wdata <= value;
    @(posedge clk);
    err = reg_bus.err;
    reg_bus.req <= 1'b0;
    data = '0;
    if (!write) begin
      @(posedge clk);
      data = reg_bus.rdata;
    end
  endtask

  task automatic reg_write(input logic [PAGE_AW-1:0] offset, input logic [31:0] value);
    logic [31:0] data;
    bit err;
    reg_access(1'b1, offset, value, data, err);
    if (err) note_error($sformatf("write to DMA offset 0x%03h answered err", offset));
  endtask

  task automatic reg_read(input logic [PAGE_AW-1:0] offset, output logic [31:0] data);
    bit err;
    reg_access(1'b0, offset, '0, data, err);
    if (err) note_error($sformatf("read of DMA offset 0x%03h answered err", offset));
  endtask

  // Reads DMA_STATUS in count consecutive cycles from the caller's cycle on.
  // Call it right after a rising edge.
  task automatic sample_status(input int unsigned count, output logic [31:0] samples[$]);
    samples.delete();
    reg_bus.req  <= 1'b1;
    reg_bus.we   <= 1'b0;
    reg_bus.addr <= {PAGE_DMA, DMA_STATUS};
    @(posedge clk);
    for (int unsigned index = 0; index < count; index++) begin
      if (index == count - 1) reg_bus.req <= 1'b0;
      @(posedge clk);
      samples.push_back(reg_bus.rdata);
    end
  endtask

  function automatic logic [31:0] status_word(input bit busy_bit, input bit done, input bit error,
                                              input dma_cause_e cause);
    logic [31:0] word = '0;
    word[DMA_STATUS_BUSY] = busy_bit;
    word[DMA_STATUS_DONE] = done;
    word[DMA_STATUS_ERROR] = error;
    word[DMA_STATUS_CAUSE_LSB+:3] = cause;
    return word;
  endfunction

  task automatic expect_reg(input logic [PAGE_AW-1:0] offset, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    reg_read(offset, data);
    if (data !== expected) begin
      note_error($sformatf(
                 "%s: offset 0x%03h reads 0x%08h, expected 0x%08h", what, offset, data, expected));
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  tb_desc_t         list       [        $];
  logic     [ 31:0] expect_bank[NUM_BANKS]    [BANK_SAMPLES];
  logic     [127:0] expect_sys [int unsigned];
  bit               sys_loose  [int unsigned];

  function automatic int unsigned row_of(input logic [31:0] addr);
    return addr >> 4;
  endfunction

  function automatic logic [127:0] random_row();
    return {next_random(), next_random(), next_random(), next_random()};
  endfunction

  // Fresh contents in every bank and in the data window
  task automatic fill_memories();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int offset = 0; offset < BANK_SAMPLES; offset++) begin
        expect_bank[bank][offset]   = next_random();
        u_bank.memory[bank][offset] = expect_bank[bank][offset];
      end
    end
    expect_sys.delete();
    sys_loose.delete();
    for (int row = 0; row < DATA_ROWS; row++) begin
      logic [127:0] value = random_row();
      expect_sys[row_of(DATA_BASE)+row] = value;
      u_mem.poke(DATA_BASE + 32'(row * 16), value);
    end
  endtask

  function automatic void apply_rows(input tb_desc_t desc, input int unsigned rows);
    for (int unsigned row = 0; row < rows; row++) begin
      int unsigned sys_row = row_of(desc.sys) + row;
      int unsigned first = desc.offset + 4 * row;
      if (desc.save) begin
        logic [127:0] value;
        for (int lane = 0; lane < 4; lane++) begin
          value[32*lane+:32] = expect_bank[desc.bank][first+lane];
        end
        expect_sys[sys_row] = value;
      end else begin
        for (int lane = 0; lane < 4; lane++) begin
          expect_bank[desc.bank][first+lane] = expect_sys[sys_row][32*lane+:32];
        end
      end
    end
  endfunction

  // Bursts split at 16 beats and at every 4 KiB line
  function automatic int unsigned burst_count(input tb_desc_t desc);
    int unsigned count = 0;
    int unsigned addr = desc.sys;
    int unsigned left = desc.rows;
    while (left > 0) begin
      int unsigned room = (PAGE_BYTES - addr % PAGE_BYTES) / 16;
      int unsigned beats = (left < 16) ? left : 16;
      if (room < beats) beats = room;
      addr += beats * 16;
      left -= beats;
      count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Descriptor lists
  // ==========================================================================
  function automatic tb_desc_t make_desc(
      input logic [31:0] addr, input bit save, input int unsigned bank, input int unsigned offset,
      input int unsigned rows, input logic [31:0] sys, input bit irq = 1'b0);
    tb_desc_t desc;
    desc.addr = addr;
    desc.sys = sys;
    desc.bank = bank;
    desc.offset = offset;
    desc.rows = rows;
    desc.save = save;
    desc.irq = irq;
    desc.last = 1'b0;
    return desc;
  endfunction

  // Chains the list in order and writes it to system memory. The last entry
  // gets the last flag unless open_end is set.
  task automatic write_list(input bit open_end = 1'b0);
    foreach (list[index]) begin
      logic [ 31:0] next = (index + 1 < list.size()) ? list[index+1].addr : 32'hFFFF_FFF0;
      logic [127:0] beat;
      if (!open_end && index == list.size() - 1) list[index].last = 1'b1;
      beat[31:0] = next;
      beat[63:32] = list[index].sys;
      beat[95:64] = (list[index].offset & 32'hFFF) | ((list[index].bank & 7) << 12)
          | ((list[index].rows & 32'h7FF) << 16);
      beat[127:96] = {29'd0, list[index].last, list[index].irq, list[index].save};
      u_mem.poke(list[index].addr, beat);
    end
  endtask

  task automatic start_list();
    reg_write(DMA_HEAD, list[0].addr);
    reg_write(DMA_CTRL, 32'h1);
  endtask

  task automatic wait_idle(input string what);
    int unsigned waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (busy && waited < IDLE_TIMEOUT);
    if (busy) note_error($sformatf("%s: DMA still busy after %0d cycles", what, waited));
  endtask

  task automatic reset_counts();
    done_pulses  = 0;
    error_pulses = 0;
    u_mem.clear_statistics();
    u_mem.clear_errors();
    u_bank.clear_statistics();
    steps_presented = 0;
    data_reads      = 0;
  endtask

  // ==========================================================================
  // Descriptor starts and fetches at the ports
  // ==========================================================================

  // A descriptor starts at the address handshake of its first burst, found
  // by its system address in list order. It waits from the beat of its fetch
  // until then. Only the first B response of a list is kept.
  bit              watch_starts = 1'b0;
  int unsigned     next_start = 0;
  longint unsigned start_cycle          [$];
  int unsigned     fetched = 0;
  int unsigned     most_waiting = 0;
  bit              read_is_fetch        [$];
  longint unsigned data_beat_cycle = 0;
  longint unsigned b_cycle = 0;
  longint unsigned write_step_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) read_is_fetch.push_back(araddr < DATA_BASE);
      if (rvalid && rready && read_is_fetch.size() != 0) begin
        if (read_is_fetch[0]) fetched++;
        else data_beat_cycle = cycle;
        if (rlast) void'(read_is_fetch.pop_front());
      end
      if (bvalid && bready && b_cycle == 0) b_cycle = cycle;
      if (bank_port.req && bank_port.write) write_step_cycle = cycle;
      if (watch_starts && next_start < list.size()) begin
        if ((!list[next_start].save && arvalid && arready && araddr == list[next_start].sys)
            || (list[next_start].save && awvalid && awready && awaddr == list[next_start].sys)) begin
          start_cycle.push_back(cycle);
          next_start++;
        end
      end
      if (watch_starts && fetched > next_start && fetched - next_start > most_waiting) begin
        most_waiting = fetched - next_start;
      end
    end
  end

  task automatic watch_list();
    watch_starts     = 1'b1;
    next_start       = 0;
    fetched          = 0;
    most_waiting     = 0;
    data_beat_cycle  = 0;
    b_cycle          = 0;
    write_step_cycle = 0;
    start_cycle.delete();
    read_is_fetch.delete();
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic check_banks(input string what);
    int unsigned mismatches = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int offset = 0; offset < BANK_SAMPLES; offset++) begin
        if (u_bank.memory[bank][offset] !== expect_bank[bank][offset]) begin
          if (mismatches < 8) begin
            $display("%s: bank %0d offset 0x%03h is 0x%08h, expected 0x%08h", what, bank, offset,
                     u_bank.memory[bank][offset], expect_bank[bank][offset]);
          end
          mismatches++;
        end
      end
    end
    if (mismatches > 0) note_error($sformatf("%s: %0d bank samples differ", what, mismatches));
  endtask

  // A loose row may hold either its old or its new value, nothing else
  task automatic check_system(input string what, input logic [127:0] old_rows[int unsigned]);
    int unsigned mismatches = 0;
    foreach (expect_sys[row]) begin
      logic [127:0] actual = u_mem.peek(32'(row) << 4);
      bit ok = (actual === expect_sys[row]);
      if (!ok && sys_loose.exists(row) && old_rows.exists(row)) ok = (actual === old_rows[row]);
      if (!ok) begin
        if (mismatches < 8) begin
          $display("%s: system row 0x%08h is %032h, expected %032h", what, row << 4, actual,
                   expect_sys[row]);
        end
        mismatches++;
      end
    end
    if (mismatches > 0) note_error($sformatf("%s: %0d system rows differ", what, mismatches));
  endtask

  task automatic check_status(input string what, input bit done, input dma_cause_e cause,
                              input int unsigned completed, input logic [31:0] err_desc,
                              input int unsigned irqs);
    logic [31:0] status;
    logic [31:0] expected;
    expected = '0;
    expected[DMA_STATUS_DONE] = done;
    expected[DMA_STATUS_ERROR] = (cause != DMA_CAUSE_NONE);
    expected[DMA_STATUS_CAUSE_LSB+:3] = cause;
    reg_read(DMA_STATUS, status);
    if (status !== expected) begin
      note_error($sformatf("%s: DMA_STATUS 0x%08h, expected 0x%08h", what, status, expected));
    end
    expect_reg(DMA_DONE_COUNT, completed, what);
    if (cause != DMA_CAUSE_NONE) expect_reg(DMA_ERR_DESC, err_desc, what);
    if (done_pulses != irqs) begin
      note_error($sformatf("%s: %0d DMA_DONE pulses, expected %0d", what, done_pulses, irqs));
    end
    if (error_pulses != ((cause != DMA_CAUSE_NONE) ? 1 : 0)) begin
      note_error($sformatf("%s: %0d DMA_ERROR pulses", what, error_pulses));
    end
  endtask

  task automatic check_bursts(input string what);
    int unsigned reads = list.size();
    int unsigned writes = 0;
    foreach (list[index]) begin
      if (list[index].save) writes += burst_count(list[index]);
      else reads += burst_count(list[index]);
    end
    if (u_mem.read_burst_count != reads || u_mem.write_burst_count != writes) begin
      note_error($sformatf(
                 "%s: %0d read and %0d write bursts, expected %0d and %0d",
                 what,
                 u_mem.read_burst_count,
                 u_mem.write_burst_count,
                 reads,
                 writes
                 ));
    end
  endtask

  // Runs the list to its end and checks every result against the model
  task automatic run_and_check(input string what);
    logic [127:0] none[int unsigned];
    int unsigned irqs = 0;
    reset_counts();
    write_list();
    start_list();
    wait_idle(what);
    foreach (list[index]) begin
      apply_rows(list[index], list[index].rows);
      irqs += list[index].irq;
    end
    check_banks(what);
    check_system(what, none);
    check_bursts(what);
    check_status(what, 1'b1, DMA_CAUSE_NONE, list.size(), '0, irqs);
    expect_reg(DMA_CUR_DESC, list[list.size()-1].addr, what);
  endtask

  function automatic logic [31:0] desc_addr(input int unsigned index);
    return DESC_BASE + 32'(index * 'h40);
  endfunction

  function automatic logic [31:0] data_addr(input int unsigned row);
    return DATA_BASE + 32'(row * 16);
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_lists();
    for (int pass = 0; pass < 2; pass++) begin
      string what = $sformatf("lists pass %0d", pass);
      if (pass == 0) u_mem.set_backpressure(0, 0, 0, 0, 0);
      else u_mem.set_backpressure(40, 40, 40, 40, 40);
      fill_memories();
      list.delete();
      list.push_back(make_desc(desc_addr(0), 1'b0, 0, 'h000, 64, data_addr('h000), 1'b1));
      list.push_back(make_desc(desc_addr(1), 1'b0, 1, 'h100, 17, data_addr('h1F0)));
      list.push_back(make_desc(desc_addr(2), 1'b1, 0, 'h040, 33, data_addr('h8FF)));
      list.push_back(make_desc(desc_addr(3), 1'b1, 5, 'hFF0, 4, data_addr('hA00), 1'b1));
      list.push_back(make_desc(desc_addr(4), 1'b0, 7, 'h000, 1024, data_addr('h1000)));
      list.push_back(make_desc(desc_addr(5), 1'b1, 7, 'h800, 1, data_addr('h300), 1'b1));
      run_and_check(what);
    end
  endtask

  task automatic test_boundary();
    u_mem.set_backpressure(20, 20, 20, 20, 20);
    fill_memories();
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b0, 2, 'h000, 40, data_addr('h0FF)));
    list.push_back(make_desc(desc_addr(1), 1'b0, 2, 'h400, 300, data_addr('h1F8)));
    list.push_back(make_desc(desc_addr(2), 1'b1, 3, 'h000, 257, data_addr('h5FF)));
    list.push_back(make_desc(desc_addr(3), 1'b1, 3, 'hF00, 64, data_addr('h7F0)));
    list.push_back(make_desc(desc_addr(4), 1'b0, 4, 'h010, 16, data_addr('h900)));
    run_and_check("boundary");
  endtask

  task automatic test_outstanding();
    fill_memories();
    u_mem.set_backpressure(0, 0, 0, 0, 90);
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b0, 2, 'h000, 256, data_addr('h000)));
    run_and_check("outstanding load");
    if (u_mem.max_outstanding_reads != DMA_MAX_OUTSTANDING) begin
      note_error($sformatf(
                 "outstanding load: at most %0d reads outstanding, expected %0d",
                 u_mem.max_outstanding_reads,
                 DMA_MAX_OUTSTANDING
                 ));
    end

    u_mem.set_backpressure(0, 0, 0, 95, 0);
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b1, 3, 'h000, 256, data_addr('h400)));
    run_and_check("outstanding save");
    if (u_mem.max_outstanding_writes != DMA_MAX_OUTSTANDING) begin
      note_error($sformatf(
                 "outstanding save: at most %0d writes outstanding, expected %0d",
                 u_mem.max_outstanding_writes,
                 DMA_MAX_OUTSTANDING
                 ));
    end
  endtask

  // Without backpressure a long transfer moves one row in every cycle, apart
  // from the fetch and the first bursts
  task automatic test_throughput();
    localparam int unsigned ROWS = 1024;
    logic [127:0] none[int unsigned];
    localparam int unsigned ALLOWANCE = 24;
    for (int pass = 0; pass < 2; pass++) begin
      string what = (pass == 0) ? "throughput load" : "throughput save";
      longint unsigned started;
      longint unsigned cycles;
      fill_memories();
      reset_counts();
      u_mem.set_backpressure(0, 0, 0, 0, 0);
      list.delete();
      list.push_back(make_desc(desc_addr(0), pass[0], 1, 'h000, ROWS, data_addr('h400)));
      write_list();
      reg_write(DMA_HEAD, list[0].addr);
      reg_write(DMA_CTRL, 32'h1);
      started = cycle;
      wait_idle(what);
      cycles = cycle - started;
      $display("%s: %0d rows in %0d cycles", what, ROWS, cycles);
      if (cycles > 64'(ROWS + ALLOWANCE)) begin
        note_error($sformatf(
                   "%s: %0d cycles for %0d rows, at most %0d expected",
                   what,
                   cycles,
                   ROWS,
                   ROWS + ALLOWANCE
                   ));
      end
      apply_rows(list[0], ROWS);
      check_banks(what);
      check_system(what, none);
    end
  endtask

  // Runs a list that stops on a fault. The caller has applied the rows that
  // must land.
  task automatic run_to_fault(input string what, input dma_cause_e cause,
                              input int unsigned completed, input logic [31:0] err_desc,
                              input logic [127:0] old_rows[int unsigned]);
    int unsigned irqs = 0;
    for (int unsigned index = 0; index < completed; index++) irqs += list[index].irq;
    wait_idle(what);
    check_banks(what);
    check_system(what, old_rows);
    check_status(what, 1'b0, cause, completed, err_desc, irqs);
  endtask

  task automatic test_read_error();
    logic [127:0] none[int unsigned];
    for (int pass = 0; pass < 2; pass++) begin
      string what = $sformatf("read error pass %0d", pass);
      int unsigned bad_desc = (pass == 0) ? 2 : 1;
      int unsigned bad_row = (pass == 0) ? 20 : 3;
      logic [1:0] resp = (pass == 0) ? RESP_SLVERR : RESP_DECERR;
      fill_memories();
      reset_counts();
      u_mem.set_backpressure(0, 0, 0, 0, 60);
      list.delete();
      for (int index = 0; index < 4; index++) begin
        list.push_back(make_desc(
                       desc_addr(index), 1'b0, index, 'h100, 48, data_addr(index * 'h100), 1'b1));
      end
      write_list();
      u_mem.inject_address_error(list[bad_desc].sys + 32'(bad_row * 16), resp, 1'b1, 1'b0);
      start_list();
      for (int index = 0; index < bad_desc; index++) apply_rows(list[index], list[index].rows);
      apply_rows(list[bad_desc], bad_row);
      run_to_fault(what, (pass == 0) ? DMA_CAUSE_SLVERR : DMA_CAUSE_DECERR, bad_desc,
                   list[bad_desc].addr, none);
      if (u_mem.max_outstanding_reads < 2) begin
        note_error($sformatf("%s: no more than one burst was outstanding", what));
      end
    end
  endtask

  task automatic test_write_error();
    logic [127:0] old_rows[int unsigned];
    fill_memories();
    reset_counts();
    u_mem.set_backpressure(10, 30, 10, 50, 10);
    list.delete();
    for (int index = 0; index < 3; index++) begin
      list.push_back(make_desc(
                     desc_addr(index), 1'b1, index, 'h000, 48, data_addr(index * 'h100), 1'b1));
    end
    write_list();
    u_mem.inject_address_error(list[1].sys + 32'(20 * 16), RESP_SLVERR, 1'b0, 1'b1);
    start_list();

    // Rows 16 to 31 of the second descriptor share the failing burst. Later
    // rows may have been written before the error came back.
    foreach (expect_sys[row]) old_rows[row] = expect_sys[row];
    foreach (list[index]) apply_rows(list[index], list[index].rows);
    for (int row = 16; row < 32; row++) begin
      expect_sys[row_of(list[1].sys)+row] = old_rows[row_of(list[1].sys)+row];
    end
    for (int row = 32; row < 48; row++) sys_loose[row_of(list[1].sys)+row] = 1'b1;
    for (int row = 0; row < 48; row++) sys_loose[row_of(list[2].sys)+row] = 1'b1;
    run_to_fault("write error", DMA_CAUSE_SLVERR, 1, list[1].addr, old_rows);
  endtask

  task automatic test_desc_error();
    logic [127:0] none[int unsigned];
    for (int kind = 0; kind < 5; kind++) begin
      string what = $sformatf("descriptor error kind %0d", kind);
      tb_desc_t bad;
      fill_memories();
      reset_counts();
      u_mem.set_backpressure(20, 20, 20, 20, 20);
      list.delete();
      list.push_back(make_desc(desc_addr(0), 1'b0, 1, 'h000, 40, data_addr('h000), 1'b1));
      list.push_back(make_desc(desc_addr(1), 1'b1, 1, 'h000, 40, data_addr('h100)));
      bad = make_desc(desc_addr(2), 1'b0, 2, 'h000, 8, data_addr('h200));
      case (kind)
        0: bad.rows = 0;
        1: begin
          bad.offset = 'hF00;
          bad.rows   = 65;
        end
        2: bad.sys = bad.sys + 8;
        3: bad.offset = 'h002;
        default: ;
      endcase
      list.push_back(bad);
      list.push_back(make_desc(desc_addr(3), 1'b0, 3, 'h000, 8, data_addr('h300)));
      write_list();
      if (kind == 4) u_mem.inject_address_error(list[2].addr, RESP_DECERR, 1'b1, 1'b0);
      start_list();
      apply_rows(list[0], list[0].rows);
      apply_rows(list[1], list[1].rows);
      run_to_fault(what, (kind == 4) ? DMA_CAUSE_DECERR : DMA_CAUSE_DESC, 2, list[2].addr, none);
      if (u_bank.refused_steps != 0) note_error($sformatf("%s: steps were refused", what));
    end
  endtask

  task automatic test_abort();
    logic [127:0] old_rows[int unsigned];
    int unsigned written;
    int unsigned left;

    // Load: rows land strictly in list order, so the written rows are a prefix
    fill_memories();
    reset_counts();
    u_mem.set_backpressure(0, 0, 10, 0, 60);
    list.delete();
    for (int index = 0; index < 3; index++) begin
      list.push_back(make_desc(desc_addr(index), 1'b0, index, 'h000, 200, data_addr(index * 'h200)
                     ));
    end
    write_list();
    start_list();
    wait (u_bank.write_steps >= 250);
    reg_write(DMA_CTRL, 32'h2);
    wait_idle("abort load");
    written = u_bank.write_steps;
    left = written;
    foreach (list[index]) begin
      int unsigned rows = (left < list[index].rows) ? left : list[index].rows;
      apply_rows(list[index], rows);
      left -= rows;
    end
    if (written >= 600) note_error("abort load: every row was written");
    check_banks("abort load");
    check_status("abort load", 1'b0, DMA_CAUSE_ABORT, written / 200, list[written/200].addr, 0);

    // A start in the first idle cycle after an abort
    begin
      tb_desc_t aborted;
      tb_desc_t restart[$];
      int unsigned aborted_rows;
      fill_memories();
      reset_counts();
      u_mem.set_backpressure(0, 0, 0, 0, 70);
      list.delete();
      list.push_back(make_desc(desc_addr(8), 1'b1, 6, 'h000, 20, data_addr('h1000)));
      list.push_back(make_desc(desc_addr(9), 1'b0, 6, 'h000, 20, data_addr('h1100), 1'b1));
      write_list();
      restart = list;
      list.delete();
      list.push_back(make_desc(desc_addr(12), 1'b0, 5, 'h000, 300, data_addr('h1200)));
      write_list();
      aborted = list[0];
      start_list();
      wait (u_bank.write_steps >= 40);
      reg_write(DMA_HEAD, restart[0].addr);
      reg_write(DMA_CTRL, 32'h2);
      @(negedge clk iff !busy);
      aborted_rows = u_bank.write_steps;
      if (!irq_error) note_error("abort: DMA_ERROR is not pulsed in the first idle cycle");
      reg_bus.req   = 1'b1;
      reg_bus.we    = 1'b1;
      reg_bus.addr  = {PAGE_DMA, DMA_CTRL};
      reg_bus.wdata = 32'h1;
      @(posedge clk);
      reg_bus.req <= 1'b0;
      @(posedge clk);
      if (!busy) note_error("abort: a start in the first idle cycle was not taken");
      wait_idle("start after abort");
      if (aborted_rows >= aborted.rows) note_error("abort: the aborted list ran to its end");
      apply_rows(aborted, aborted_rows);
      list = restart;
      foreach (list[index]) apply_rows(list[index], list[index].rows);
      check_banks("start after abort");
      check_system("start after abort", old_rows);
      expect_reg(DMA_DONE_COUNT, 2, "start after abort");
      expect_reg(DMA_STATUS, 32'h2, "start after abort");
      if (done_pulses != 1) note_error("start after abort: DMA_DONE not pulsed once");
    end

    // Save: every row holds its old or its new value
    fill_memories();
    reset_counts();
    u_mem.set_backpressure(10, 50, 10, 30, 10);
    list.delete();
    for (int index = 0; index < 2; index++) begin
      list.push_back(make_desc(
                     desc_addr(index), 1'b1, index + 2, 'h000, 200, data_addr(index * 'h200)));
    end
    write_list();
    start_list();
    wait (u_mem.write_beat_count >= 100);
    reg_write(DMA_CTRL, 32'h2);
    foreach (expect_sys[row]) old_rows[row] = expect_sys[row];
    foreach (list[index]) begin
      apply_rows(list[index], list[index].rows);
      for (int row = 0; row < list[index].rows; row++) begin
        sys_loose[row_of(list[index].sys)+row] = 1'b1;
      end
    end
    wait_idle("abort save");
    check_system("abort save", old_rows);
    expect_reg(DMA_STATUS, 32'h4 | (32'(DMA_CAUSE_ABORT) << 4), "abort save");
    if (u_mem.write_beat_count >= 400) note_error("abort save: every row was written");
    if (error_pulses != 1) note_error($sformatf("abort save: %0d DMA_ERROR pulses", error_pulses));

    // Abort while idle changes nothing
    reset_counts();
    reg_write(DMA_CTRL, 32'h2);
    repeat (4) @(posedge clk);
    if (busy || error_pulses != 0) note_error("abort while idle had an effect");
    expect_reg(DMA_STATUS, 32'h4 | (32'(DMA_CAUSE_ABORT) << 4), "abort while idle");
  endtask

  task automatic test_bank_lost();
    logic [127:0] none[int unsigned];
    int unsigned lost_rows;

    // A bank taken back while its load is in flight
    fill_memories();
    reset_counts();
    u_mem.set_backpressure(0, 0, 0, 0, 30);
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b0, 1, 'h000, 64, data_addr('h000), 1'b1));
    list.push_back(make_desc(desc_addr(1), 1'b0, 2, 'h100, 128, data_addr('h100)));
    list.push_back(make_desc(desc_addr(2), 1'b0, 3, 'h000, 64, data_addr('h200)));
    write_list();
    start_list();
    wait (u_bank.write_steps >= 64 + 30);
    @(posedge clk);
    u_bank.set_owner(2, OWNER_ALU);
    wait_idle("bank lost");
    lost_rows = u_bank.write_steps - 64;
    if (lost_rows >= 128) note_error("bank lost: every row of the lost bank was written");
    if (u_bank.refused_steps > 2) begin
      note_error($sformatf("bank lost: %0d steps refused, at most 2 expected", u_bank.refused_steps
                 ));
    end
    apply_rows(list[0], 64);
    apply_rows(list[1], lost_rows);
    run_to_fault("bank lost", DMA_CAUSE_BANK, 1, list[1].addr, none);
    u_bank.set_owner(2, OWNER_DMA);

    // A bank the DMA does not hold when its descriptor comes up
    fill_memories();
    reset_counts();
    u_bank.set_owner(4, OWNER_FE);
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b1, 0, 'h000, 24, data_addr('h000)));
    list.push_back(make_desc(desc_addr(1), 1'b1, 4, 'h000, 24, data_addr('h100)));
    write_list();
    start_list();
    apply_rows(list[0], 24);
    run_to_fault("bank not held", DMA_CAUSE_BANK, 1, list[1].addr, none);
    if (u_bank.refused_steps != 0 || u_bank.read_steps != 24) begin
      note_error(
          $sformatf(
          "bank not held: %0d read and %0d refused steps", u_bank.read_steps, u_bank.refused_steps
          ));
    end
    if (u_mem.write_burst_count != burst_count(list[0])) begin
      note_error("bank not held: bursts were issued for the bank not held");
    end
    u_bank.set_owner(4, OWNER_DMA);
    @(posedge clk);
  endtask

  // A claim still in flight when the first descriptor's transfers would
  // start. The claim cycle is swept across that point.
  task automatic test_cex_1();
    localparam int unsigned BANK = 1;
    localparam int unsigned LAST_DELAY = 24;
    logic [127:0] none[int unsigned];
    int first_fail = -1;
    int last_pass = -1;

    fill_memories();
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    for (int delay = 0; delay <= LAST_DELAY; delay++) begin
      string what = $sformatf("cex_1 claim %0d cycles after START", delay);
      longint unsigned start_cycle;
      longint unsigned claim_cycle;
      logic [31:0] status;

      u_bank.set_owner(BANK, OWNER_NONE);
      repeat (2) @(posedge clk);
      reset_counts();
      list.delete();
      list.push_back(make_desc(desc_addr(0), 1'b0, BANK, 'h200, 2, data_addr('h040)));
      write_list();
      reg_write(DMA_HEAD, list[0].addr);

      // START in cycle s, CLAIM(bank 1, DMA) in cycle s + delay
      @(posedge clk);
      start_cycle = cycle + 1;
      claim_cycle = start_cycle + 64'(delay);
      reg_bus.req   <= 1'b1;
      reg_bus.we    <= 1'b1;
      reg_bus.addr  <= {PAGE_DMA, DMA_CTRL};
      reg_bus.wdata <= 32'h1;
      fork
        begin
          repeat (delay) @(posedge clk);
          u_bank.command(BANK, OWNER_DMA);
        end
      join_none
      @(posedge clk);
      reg_bus.req <= 1'b0;
      wait_idle(what);
      repeat (4) @(posedge clk);
      reg_read(DMA_STATUS, status);

      if (status[DMA_STATUS_ERROR]) begin
        if (first_fail < 0) first_fail = delay;
        if (data_reads != 0 || u_mem.read_burst_count != 1) begin
          note_error($sformatf("%s: %0d data reads issued after the fault", what, data_reads));
        end
        if (steps_presented != 0) begin
          note_error($sformatf("%s: %0d bank steps presented", what, steps_presented));
        end
        check_banks(what);
        check_status(what, 1'b0, DMA_CAUSE_BANK, 0, list[0].addr, 0);

        // The claim is in effect now, and the same list runs through
        run_and_check({what, ", restarted"});
      end else begin
        last_pass = delay;
        if (data_reads == 0 || first_data_read_cycle < claim_cycle + 2) begin
          note_error($sformatf(
                     "%s: data read in cycle %0d, before the claim of cycle %0d is in effect",
                     what,
                     first_data_read_cycle,
                     claim_cycle
                     ));
        end
        apply_rows(list[0], list[0].rows);
        check_banks(what);
        check_system(what, none);
        check_status(what, 1'b1, DMA_CAUSE_NONE, 1, '0, 0);
      end
    end

    $display("cex_1: last completed list with the claim %0d cycles after START, first stopped %0d",
             last_pass, first_fail);
    if (first_fail < 0 || last_pass < 0 || first_fail != last_pass + 1) begin
      note_error($sformatf(
                 "cex_1: claims up to %0d cycles after START must complete and later ones stop, found last completed %0d and first stopped %0d",
                 LAST_DELAY,
                 last_pass,
                 first_fail
                 ));
    end

    // A bank taken during a load: no step after the change is in effect, and
    // no step accepted after a refused one
    begin
      longint unsigned release_cycle;
      int unsigned written;
      fill_memories();
      reset_counts();
      u_bank.set_owner(BANK, OWNER_DMA);
      list.delete();
      list.push_back(make_desc(desc_addr(1), 1'b0, BANK, 'h000, 512, data_addr('h100)));
      write_list();
      start_list();
      wait (u_bank.write_steps >= 100);
      @(posedge clk);
      release_cycle = cycle + 1;
      fork
        u_bank.command(BANK, OWNER_NONE);
      join_none
      wait_idle("cex_1 release");
      written = u_bank.write_steps;
      if (last_step_cycle > release_cycle + 2) begin
        note_error($sformatf(
                   "cex_1 release: step presented in cycle %0d, after the change of cycle %0d took effect in %0d",
                   last_step_cycle,
                   release_cycle,
                   release_cycle + 2
                   ));
      end
      if (u_bank.refused_steps == 0 || u_bank.refused_steps > 2) begin
        note_error($sformatf(
                   "cex_1 release: %0d steps refused, expected 1 or 2", u_bank.refused_steps));
      end
      if (u_bank.late_accepts != 0) begin
        note_error($sformatf(
                   "cex_1 release: %0d steps accepted after a refused one", u_bank.late_accepts));
      end
      if (written >= list[0].rows) note_error("cex_1 release: every row was written");
      apply_rows(list[0], written);
      run_to_fault("cex_1 release", DMA_CAUSE_BANK, 0, list[0].addr, none);
      u_bank.set_owner(BANK, OWNER_DMA);
      @(posedge clk);
    end
  endtask

  // The bank of a load is released while the system memory holds both read
  // beats. Pass 0 reads the status in the first idle cycle, pass 1 starts a
  // list there.
  task automatic test_cex_2();
    localparam int unsigned BANK = 0;
    localparam int unsigned HOLD_CYCLES = 60;
    logic [127:0] none[int unsigned];

    for (int pass = 0; pass < 2; pass++) begin
      string what = $sformatf("cex_2 pass %0d", pass);
      longint unsigned release_cycle;
      longint unsigned idle_cycle;
      logic [31:0] samples[$];
      logic [31:0] status;

      fill_memories();
      reset_counts();
      u_mem.set_backpressure(0, 0, 0, 0, 0);
      u_bank.set_owner(BANK, OWNER_DMA);
      list.delete();
      list.push_back(make_desc(desc_addr(2), 1'b0, BANK, 'h100, 2, data_addr('h080)));
      write_list();
      start_list();

      // Hold R once the descriptor beat is in, before the data burst
      wait (u_mem.read_beat_count >= 1);
      u_mem.set_backpressure(0, 0, 0, 0, 100);
      wait (u_mem.read_burst_count >= 2);
      repeat (3) @(posedge clk);
      if (u_mem.read_beat_count != 1) begin
        note_error($sformatf(
                   "%s: %0d read beats arrived before the hold", what, u_mem.read_beat_count));
      end

      // RELEASE(bank 0, DMA) in cycle m, with DMA_STATUS read in m to m+5
      @(posedge clk);
      release_cycle = cycle + 1;
      fork
        u_bank.command(BANK, OWNER_NONE);
      join_none
      sample_status(6, samples);
      foreach (samples[index]) begin
        logic [31:0] expected = status_word(
            1'b1, 1'b0, 1'b0, (index < 3) ? DMA_CAUSE_NONE : DMA_CAUSE_BANK
        );
        if (samples[index] !== expected) begin
          note_error($sformatf(
                     "%s: DMA_STATUS in cycle m+%0d is 0x%08h, expected 0x%08h",
                     what,
                     index,
                     samples[index],
                     expected
                     ));
        end
      end

      // START while stopping, and the bank claimed back for the next list
      reg_write(DMA_CTRL, 32'h1);
      @(posedge clk);
      fork
        u_bank.command(BANK, OWNER_DMA);
      join_none
      repeat (HOLD_CYCLES) @(posedge clk);
      if (!busy) note_error($sformatf("%s: idle while both read beats are held", what));

      // Return the beats
      u_mem.set_backpressure(0, 0, 0, 0, 0);
      @(negedge clk iff !busy);
      idle_cycle = cycle;
      if (u_mem.read_beat_count != 3 || idle_cycle <= last_read_beat_cycle) begin
        note_error($sformatf(
                   "%s: idle in cycle %0d with %0d of 3 read beats in, the last in cycle %0d",
                   what,
                   idle_cycle,
                   u_mem.read_beat_count,
                   last_read_beat_cycle
                   ));
      end
      if (!irq_error)
        note_error($sformatf("%s: DMA_ERROR not pulsed in the first idle cycle", what));

      if (pass == 0) begin
        // ERROR in the first idle cycle, and the START made while busy is gone
        reg_bus.req  = 1'b1;
        reg_bus.we   = 1'b0;
        reg_bus.addr = {PAGE_DMA, DMA_STATUS};
        @(posedge clk);
        reg_bus.req <= 1'b0;
        @(negedge clk);
        status = reg_bus.rdata;
        if (status !== status_word(1'b0, 1'b0, 1'b1, DMA_CAUSE_BANK)) begin
          note_error($sformatf("%s: DMA_STATUS 0x%08h in the first idle cycle", what, status));
        end
        repeat (20) @(posedge clk);
        if (busy || u_mem.read_burst_count != 2) begin
          note_error($sformatf("%s: the START written while stopping was taken", what));
        end
        if (steps_presented != 0) begin
          note_error($sformatf("%s: %0d bank steps presented", what, steps_presented));
        end
        run_to_fault(what, DMA_CAUSE_BANK, 0, list[0].addr, none);
      end else begin
        reg_bus.req   = 1'b1;
        reg_bus.we    = 1'b1;
        reg_bus.addr  = {PAGE_DMA, DMA_CTRL};
        reg_bus.wdata = 32'h1;
        @(posedge clk);
        reg_bus.req <= 1'b0;
        @(posedge clk);
        if (!busy) note_error($sformatf("%s: a START in the first idle cycle was not taken", what));
        wait_idle(what);
        if (u_bank.write_steps != list[0].rows) begin
          note_error($sformatf(
                     "%s: %0d rows written by the second list, expected %0d",
                     what,
                     u_bank.write_steps,
                     list[0].rows
                     ));
        end
        apply_rows(list[0], list[0].rows);
        check_banks(what);
        expect_reg(DMA_STATUS, status_word(1'b0, 1'b1, 1'b0, DMA_CAUSE_NONE), what);
        expect_reg(DMA_DONE_COUNT, 1, what);
      end
    end
  endtask

  // ==========================================================================
  // Descriptor start at the address handshake
  // ==========================================================================

  // D0 is a one-row LOAD whose read beat is held, so the SAVEs after it start
  // only once it has completed. Returns with awready held low and D1 ready
  // to present its write request.
  task automatic hold_first_load(input string what);
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    write_list();
    watch_list();
    start_list();
    wait (fetched >= 2);
    u_mem.set_backpressure(0, 0, 0, 0, 100);
    repeat (40) @(posedge clk);
    if (data_reads != 1 || u_mem.read_beat_count != 2) begin
      note_error($sformatf(
                 "%s: %0d data reads and %0d read beats before the hold",
                 what,
                 data_reads,
                 u_mem.read_beat_count
                 ));
    end
    u_mem.set_backpressure(100, 0, 0, 0, 100);
    repeat (3) @(posedge clk);
    u_mem.set_backpressure(100, 0, 0, 0, 0);
  endtask

  // Reads DMA_CUR_DESC in count consecutive cycles. The descriptor expected
  // in cycle t is the one whose first handshake came last before t-1.
  task automatic check_cur_desc(input string what, input int unsigned count);
    logic [31:0] samples[$];
    longint unsigned first;
    int unsigned mismatches = 0;
    reg_bus.req  <= 1'b1;
    reg_bus.we   <= 1'b0;
    reg_bus.addr <= {PAGE_DMA, DMA_CUR_DESC};
    @(posedge clk);
    first = cycle;
    for (int unsigned index = 0; index < count; index++) begin
      if (index == count - 1) reg_bus.req <= 1'b0;
      @(posedge clk);
      samples.push_back(reg_bus.rdata);
    end
    foreach (samples[index]) begin
      longint unsigned read_cycle = first + 64'(index);
      logic [31:0] expected = '0;
      foreach (start_cycle[started]) begin
        if (start_cycle[started] + 2 <= read_cycle) expected = list[started].addr;
      end
      if (samples[index] !== expected) begin
        if (mismatches < 4) begin
          $display("%s: DMA_CUR_DESC in cycle %0d is 0x%08h, expected 0x%08h", what, read_cycle,
                   samples[index], expected);
        end
        mismatches++;
      end
    end
    if (mismatches > 0)
      note_error($sformatf("%s: %0d reads of DMA_CUR_DESC differ", what, mismatches));
  endtask

  task automatic test_start();
    logic [127:0] none[int unsigned];
    longint unsigned release_cycle;

    // D2's bank is released while D1's write request waits. D1 completes,
    // then the list stops at D2 without a request for it.
    fill_memories();
    reset_counts();
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b0, 0, 'h000, 1, data_addr('h010), 1'b1));
    list.push_back(make_desc(desc_addr(1), 1'b1, 1, 'h040, 1, data_addr('h020), 1'b1));
    list.push_back(make_desc(desc_addr(2), 1'b1, 2, 'h080, 1, data_addr('h030)));
    list.push_back(make_desc(desc_addr(3), 1'b1, 3, 'h0C0, 1, data_addr('h040)));
    hold_first_load("start release");
    wait (awvalid);
    repeat (30) @(posedge clk);
    release_cycle = cycle + 1;
    u_bank.command(2, OWNER_NONE);
    repeat (120) @(posedge clk);
    if (u_mem.write_burst_count != 0) note_error("start release: awready was not held");
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    apply_rows(list[0], 1);
    apply_rows(list[1], 1);
    run_to_fault("start release", DMA_CAUSE_BANK, 2, list[2].addr, none);
    if (u_mem.write_burst_count != 1 || u_bank.refused_steps != 0) begin
      note_error($sformatf(
                 "start release: %0d write bursts and %0d refused steps, expected 1 and 0",
                 u_mem.write_burst_count,
                 u_bank.refused_steps
                 ));
    end
    if (start_cycle.size() != 2 || start_cycle[1] <= release_cycle + 2) begin
      note_error("start release: D1 did not wait across the release");
    end
    if (most_waiting > 2) begin
      note_error($sformatf("start release: %0d fetched descriptors waited", most_waiting));
    end
    u_bank.set_owner(2, OWNER_DMA);
    @(posedge clk);

    // Prefetch depth while the first SAVE waits for awready
    fill_memories();
    reset_counts();
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b0, 0, 'h000, 1, data_addr('h010)));
    for (int index = 1; index < 8; index++) begin
      list.push_back(make_desc(
                     desc_addr(index), 1'b1, index, 'h100, 1, data_addr('h100 + index * 'h10)));
    end
    hold_first_load("start prefetch");
    fork
      begin
        repeat (150) @(posedge clk);
        u_mem.set_backpressure(0, 0, 0, 0, 0);
      end
      check_cur_desc("start prefetch", 300);
    join
    wait_idle("start prefetch");
    foreach (list[index]) apply_rows(list[index], 1);
    check_banks("start prefetch");
    check_system("start prefetch", none);
    check_status("start prefetch", 1'b1, DMA_CAUSE_NONE, list.size(), '0, 0);
    if (most_waiting != 2) begin
      note_error($sformatf(
                 "start prefetch: at most %0d fetched descriptors waited, expected 2", most_waiting
                 ));
    end

    // DMA_CUR_DESC while the first LOAD after a SAVE waits for arready
    fill_memories();
    reset_counts();
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b1, 0, 'h000, 1, data_addr('h010)));
    for (int index = 1; index < 4; index++) begin
      list.push_back(make_desc(
                     desc_addr(index), 1'b0, index, 'h200, 1, data_addr('h200 + index * 'h10)));
    end
    u_mem.set_backpressure(0, 0, 0, 100, 0);
    write_list();
    watch_list();
    start_list();
    wait (fetched >= 3);
    repeat (10) @(posedge clk);
    u_mem.set_backpressure(0, 0, 100, 0, 0);
    fork
      begin
        repeat (150) @(posedge clk);
        u_mem.set_backpressure(0, 0, 0, 0, 0);
      end
      check_cur_desc("start current", 300);
    join
    wait_idle("start current");
    foreach (list[index]) apply_rows(list[index], 1);
    check_banks("start current");
    check_system("start current", none);
    check_status("start current", 1'b1, DMA_CAUSE_NONE, list.size(), '0, 0);
    if (start_cycle.size() != 4 || start_cycle[1] < b_cycle + 140) begin
      note_error("start current: D1's read request did not wait for arready");
    end

    // The bank of a SAVE whose first request is presented but not accepted is
    // taken. The fault is at the change and the beat goes out without strobes.
    for (int pass = 0; pass < 2; pass++) begin
      string what = $sformatf("start presented pass %0d", pass);
      logic [31:0] samples[$];
      fill_memories();
      reset_counts();
      list.delete();
      list.push_back(make_desc(desc_addr(0), pass[0], 4, 'h300, 1, data_addr('h300), 1'b1));
      write_list();
      watch_list();
      u_mem.set_backpressure(0, 0, 0, 0, 0);
      start_list();
      wait (fetched >= 1);
      if (pass == 0) u_mem.set_backpressure(0, 0, 100, 0, 0);
      else u_mem.set_backpressure(100, 0, 0, 0, 0);
      wait ((pass == 0) ? (arvalid && araddr == list[0].sys) : (awvalid && awaddr == list[0].sys));
      repeat (5) @(posedge clk);
      fork
        u_bank.command(4, OWNER_FE);
      join_none
      sample_status(6, samples);
      foreach (samples[index]) begin
        logic [31:0] expected = status_word(
            1'b1, 1'b0, 1'b0, (index < 3) ? DMA_CAUSE_NONE : DMA_CAUSE_BANK
        );
        if (samples[index] !== expected) begin
          note_error($sformatf(
                     "%s: DMA_STATUS in cycle m+%0d is 0x%08h, expected 0x%08h",
                     what,
                     index,
                     samples[index],
                     expected
                     ));
        end
      end
      u_mem.set_backpressure(0, 0, 0, 0, 0);
      run_to_fault(what, DMA_CAUSE_BANK, 0, list[0].addr, none);
      if (start_cycle.size() != 1) begin
        note_error($sformatf("%s: %0d descriptors started, expected 1", what, start_cycle.size()));
      end
      if (u_bank.refused_steps != 0) note_error($sformatf("%s: steps were refused", what));
      u_bank.set_owner(4, OWNER_DMA);
      @(posedge clk);
    end

    // Bank of D1 claimed around the completion of D0
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned outcomes[2] = '{0, 0};
      for (int delay = 0; delay <= 12; delay++) begin
        string what = $sformatf("start claim pass %0d delay %0d", pass, delay);
        longint unsigned effect_cycle;
        longint unsigned own_by;
        bit completed;
        fill_memories();
        reset_counts();
        u_mem.set_backpressure(0, 0, 0, 0, 0);
        u_bank.set_owner(1, OWNER_NONE);
        list.delete();
        list.push_back(make_desc(desc_addr(0), pass[0], 0, 'h600, 1, data_addr('h600)));
        list.push_back(make_desc(desc_addr(1), !pass[0], 1, 'h600, 1, data_addr('h700)));
        write_list();
        watch_list();
        start_list();
        wait (fetched >= 2);
        if (pass == 0) u_mem.set_backpressure(0, 0, 0, 0, 100);
        else u_mem.set_backpressure(0, 0, 0, 100, 0);
        repeat (40) @(posedge clk);
        if (write_step_cycle != 0 || b_cycle != 0) note_error($sformatf("%s: D0 was not held", what));
        @(posedge clk);
        fork
          begin
            repeat (delay) @(posedge clk);
            effect_cycle = cycle + 3;
            u_bank.command(1, OWNER_DMA);
          end
          begin
            repeat (6) @(posedge clk);
            u_mem.set_backpressure(0, 0, 0, 0, 0);
          end
        join
        wait_idle(what);

        // Owned in the cycle after D0 completes
        own_by = (pass == 0) ? write_step_cycle + 3 : b_cycle + 2;
        completed = effect_cycle <= own_by;
        outcomes[completed]++;
        apply_rows(list[0], 1);
        if (completed) apply_rows(list[1], 1);
        check_banks(what);
        check_system(what, none);
        if (completed) check_status(what, 1'b1, DMA_CAUSE_NONE, 2, '0, 0);
        else check_status(what, 1'b0, DMA_CAUSE_BANK, 1, list[1].addr, 0);
        if (start_cycle.size() != 1 + completed) begin
          note_error($sformatf("%s: %0d descriptors started, expected %0d", what,
                               start_cycle.size(), 1 + completed));
        end
        u_bank.set_owner(1, OWNER_DMA);
        @(posedge clk);
      end
      if (outcomes[0] == 0 || outcomes[1] == 0) begin
        note_error($sformatf("start claim pass %0d: the sweep did not reach both outcomes", pass));
      end
    end
    watch_starts = 1'b0;
  endtask

  // ==========================================================================
  // Completion in the cycle of a bank change
  // ==========================================================================

  // A one-row descriptor on bank 1 is let go at a swept distance from a
  // TRANSFER of its bank, for a SAVE from 6 cycles before to 6 after. It completes when its completion comes by the
  // cycle e in which the change takes effect, that is with its last write
  // step by e-2 (LOAD) or its B response by e-1 (SAVE).
  task automatic test_change_done();
    localparam int unsigned BANK = 1;
    logic [127:0] none[int unsigned];
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned outcomes[2] = '{0, 0};
      for (int delay = 0; delay <= 12; delay++) begin
        string what = $sformatf("change done pass %0d delay %0d", pass, delay);
        longint unsigned effect_cycle;
        longint unsigned last_cycle;
        bit completed;
        fill_memories();
        reset_counts();
        u_mem.set_backpressure(0, 0, 0, 0, 0);
        list.delete();
        list.push_back(make_desc(desc_addr(0), pass[0], BANK, 'h400, 1, data_addr('h400), 1'b1));
        write_list();
        watch_list();
        start_list();
        wait (fetched >= 1);
        if (pass == 0) u_mem.set_backpressure(0, 0, 0, 0, 100);
        else u_mem.set_backpressure(0, 0, 0, 100, 0);
        repeat (40) @(posedge clk);
        @(posedge clk);
        fork
          begin
            repeat (delay) @(posedge clk);
            effect_cycle = cycle + 3;
            u_bank.command(BANK, OWNER_FE);
          end
          begin
            repeat ((pass == 0) ? 0 : 6) @(posedge clk);
            u_mem.set_backpressure(0, 0, 0, 0, 0);
          end
        join
        wait_idle(what);
        last_cycle = (pass == 0) ? write_step_cycle + 2 : b_cycle + 1;
        completed  = last_cycle <= effect_cycle && (pass == 1 || write_step_cycle != 0);
        outcomes[completed]++;
        if (completed) begin
          apply_rows(list[0], 1);
          check_banks(what);
          check_system(what, none);
          check_status(what, 1'b1, DMA_CAUSE_NONE, 1, '0, 1);
        end else begin
          if (pass == 1) begin
            apply_rows(list[0], 1);
            check_system(what, none);
          end else begin
            check_banks(what);
          end
          check_status(what, 1'b0, DMA_CAUSE_BANK, 0, list[0].addr, 0);
        end
        u_bank.set_owner(BANK, OWNER_DMA);
        @(posedge clk);
      end
      if (outcomes[0] == 0 || outcomes[1] == 0) begin
        note_error($sformatf("change done pass %0d: the sweep did not reach both outcomes", pass));
      end
    end
    watch_starts = 1'b0;
  endtask

  // ==========================================================================
  // Completion in the cycle of an ABORT
  // ==========================================================================

  // D0 is let go at a swept distance from an ABORT written in cycle m, with
  // c = m-1. D0 has completed when its read beat came before c-2 (LOAD) or
  // its B response before m (SAVE), and DMA_ERR_DESC then names D1. A read
  // beat taken before c reaches the bank in either case.
  task automatic test_abort_done();
    logic [127:0] none[int unsigned];
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned outcomes[2] = '{0, 0};
      for (int delay = 0; delay <= 10; delay++) begin
        string what = $sformatf("abort done pass %0d delay %0d", pass, delay);
        longint unsigned abort_cycle;
        bit completed;
        fill_memories();
        reset_counts();
        u_mem.set_backpressure(0, 0, 0, 0, 0);
        list.delete();
        list.push_back(make_desc(desc_addr(0), pass[0], 1, 'h500, 1, data_addr('h500), 1'b1));
        list.push_back(make_desc(desc_addr(1), 1'b1, 2, 'h000, 64, data_addr('h600)));
        write_list();
        watch_list();
        start_list();
        wait (fetched >= 2);
        if (pass == 0) u_mem.set_backpressure(0, 0, 0, 0, 100);
        else u_mem.set_backpressure(0, 0, 0, 100, 0);
        repeat (40) @(posedge clk);
        @(posedge clk);
        u_mem.set_backpressure(0, 0, 0, 0, 0);
        repeat (delay) @(posedge clk);
        abort_cycle = cycle + 1;
        reg_bus.req   <= 1'b1;
        reg_bus.we    <= 1'b1;
        reg_bus.addr  <= {PAGE_DMA, DMA_CTRL};
        reg_bus.wdata <= 32'h2;
        @(posedge clk);
        reg_bus.req <= 1'b0;
        wait_idle(what);
        completed = (pass == 0) ? data_beat_cycle != 0 && data_beat_cycle + 3 < abort_cycle
            : b_cycle != 0 && b_cycle < abort_cycle;
        outcomes[completed]++;
        if (pass == 0) begin
          if (data_beat_cycle != 0 && data_beat_cycle + 1 < abort_cycle) apply_rows(list[0], 1);
          check_banks(what);
        end
        check_status(what, 1'b0, DMA_CAUSE_ABORT, completed, list[completed].addr, completed);
      end
      if (outcomes[0] == 0 || outcomes[1] == 0) begin
        note_error($sformatf("abort done pass %0d: the sweep did not reach both outcomes", pass));
      end
    end
    watch_starts = 1'b0;
  endtask

  task automatic test_order();
    for (int pass = 0; pass < 2; pass++) begin
      fill_memories();
      u_mem.set_backpressure(50, 50, 50, 50, 50);
      list.delete();
      list.push_back(make_desc(desc_addr(0), 1'b1, 3, 'h200, 40, data_addr('h000)));
      list.push_back(make_desc(desc_addr(1), 1'b0, 3, 'h200, 40, data_addr('h100)));
      list.push_back(make_desc(desc_addr(2), 1'b1, 3, 'h200, 40, data_addr('h200)));
      list.push_back(make_desc(desc_addr(3), 1'b0, 3, 'h200, 40, data_addr('h000)));
      if (pass == 1) begin
        list.push_back(make_desc(desc_addr(4), 1'b0, 3, 'h200, 40, data_addr('h300)));
        list.push_back(make_desc(desc_addr(5), 1'b1, 3, 'h200, 40, data_addr('h300)));
      end
      run_and_check($sformatf("order pass %0d", pass));
    end
  endtask

  task automatic test_random(input int unsigned lists);
    for (int iteration = 0; iteration < lists; iteration++) begin
      string what = $sformatf("random list %0d", iteration);
      int unsigned count = pick(1, 10);
      int unsigned slots[$];
      u_mem.set_backpressure(pick(0, 70), pick(0, 70), pick(0, 70), pick(0, 70), pick(0, 70));
      if (iteration % 4 == 0) fill_memories();
      for (int slot = 0; slot < 64; slot++) slots.push_back(slot);
      list.delete();
      for (int index = 0; index < count; index++) begin
        int unsigned rows = (pick(0, 7) == 0) ? pick(100, 400) : pick(1, 40);
        int unsigned offset_row = pick(0, BANK_ROWS - rows);
        int unsigned sys_row = pick(0, DATA_ROWS - rows);
        int unsigned place = pick(0, slots.size() - 1);
        logic [31:0] addr = DESC_BASE + 32'(slots[place] * 16 * 37);
        slots.delete(place);
        list.push_back(make_desc(
                       addr,
                       1'(pick(
                           0, 1
                       )),
                       pick(
                           0, NUM_BANKS - 1
                       ),
                       offset_row * 4,
                       rows,
                       data_addr(
                           sys_row
                       ),
                       1'(pick(
                           0, 1))
                       ));
      end
      run_and_check(what);
    end
  endtask

  task automatic test_regs();
    logic [31:0] data;
    bit err;
    int unsigned unknown[] = '{'h018, 'h01C, 'h100, 'hFFC, 'h002};

    foreach (unknown[index]) begin
      reg_access(1'b0, 12'(unknown[index]), '0, data, err);
      if (!err) note_error($sformatf("regs: offset 0x%03h did not answer err", unknown[index]));
      reg_access(1'b1, 12'(unknown[index]), 32'h1, data, err);
      if (!err) note_error($sformatf("regs: write to 0x%03h did not answer err", unknown[index]));
      if (busy) note_error("regs: a write to an unknown offset started the DMA");
    end
    expect_reg(DMA_STATUS, '0, "regs after reset");
    expect_reg(DMA_DONE_COUNT, '0, "regs after reset");
    reg_write(DMA_HEAD, 32'h1234_567F);
    expect_reg(DMA_HEAD, 32'h1234_5670, "regs head");
    expect_reg(DMA_CTRL, '0, "regs control");

    // Start and abort together start nothing
    reg_write(DMA_CTRL, 32'h3);
    @(posedge clk);
    if (busy) note_error("regs: START with ABORT started the DMA");

    // A second start while busy is ignored
    fill_memories();
    reset_counts();
    u_mem.set_backpressure(0, 0, 0, 0, 50);
    list.delete();
    list.push_back(make_desc(desc_addr(0), 1'b0, 0, 'h000, 200, data_addr('h000)));
    list.push_back(make_desc(desc_addr(1), 1'b1, 0, 'h000, 30, data_addr('h400), 1'b1));
    write_list();
    start_list();
    reg_write(DMA_HEAD, desc_addr(1));
    reg_write(DMA_CTRL, 32'h1);
    expect_reg(DMA_STATUS, 32'h1, "regs busy");
    wait_idle("regs second start");
    foreach (list[index]) apply_rows(list[index], list[index].rows);
    check_banks("regs second start");
    check_status("regs second start", 1'b1, DMA_CAUSE_NONE, 2, '0, 1);
  endtask

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  initial begin
    string test_name;
    int unsigned seed;
    int unsigned random_lists;
    test_name = "all";
    seed = 1;
    random_lists = 12;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("tb_seed=%d", seed)) random_state = seed * 32'h9E37_79B9 + 1;
    void'($value$plusargs("random_lists=%d", random_lists));
    $display("tb_mbp_dma: test %s, seed %0d", test_name, seed);

    u_clkrst.assert_reset(8);
    for (int bank = 0; bank < NUM_BANKS; bank++) u_bank.set_owner(bank, OWNER_DMA);
    repeat (2) @(posedge clk);

    if (test_name == "regs" || test_name == "all") test_regs();
    if (test_name == "lists" || test_name == "all") test_lists();
    if (test_name == "boundary" || test_name == "all") test_boundary();
    if (test_name == "outstanding" || test_name == "all") test_outstanding();
    if (test_name == "throughput" || test_name == "all") test_throughput();
    if (test_name == "read_error" || test_name == "all") test_read_error();
    if (test_name == "write_error" || test_name == "all") test_write_error();
    if (test_name == "desc_error" || test_name == "all") test_desc_error();
    if (test_name == "abort" || test_name == "all") test_abort();
    if (test_name == "bank_lost" || test_name == "all") test_bank_lost();
    if (test_name == "cex_1" || test_name == "all") test_cex_1();
    if (test_name == "cex_2" || test_name == "all") test_cex_2();
    if (test_name == "order" || test_name == "all") test_order();
    if (test_name == "start" || test_name == "all") test_start();
    if (test_name == "change_done" || test_name == "all") test_change_done();
    if (test_name == "abort_done" || test_name == "all") test_abort_done();
    if (test_name == "random" || test_name == "all") test_random(random_lists);

    repeat (10) @(posedge clk);
    $display("tb_mbp_dma: ended at cycle %0d", cycle);
    if (error_count == 0 && pending_expected_errors() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, first: %s", error_count, first_error);
    end
    $finish;
  end

endmodule
