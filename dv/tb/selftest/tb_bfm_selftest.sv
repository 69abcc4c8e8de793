// ============================================================================
// tb_bfm_selftest.sv  Self-test of the testbench models
// ============================================================================

module tb_bfm_selftest;

  import mbp_tb_pkg::*;

  localparam logic [31:0] REGION_RANDOM = 32'h0010_0000;
  localparam logic [31:0] REGION_LIMIT = 32'h0020_0000;
  localparam logic [31:0] REGION_ERROR = 32'h0030_0000;
  localparam logic [31:0] REGION_PROTOCOL = 32'h0040_0000;
  localparam logic [31:0] REGION_IMAGE = 32'h0000_1000;
  localparam int unsigned STREAM_PERIOD = 6;

  typedef logic [27:0] row_t;

  typedef struct packed {
    logic [31:0] addr;
    logic [7:0]  len;
  } read_t;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  mbp_tb_clkrst clkrst (
      .clk_o  (clk),
      .rst_no (rst_n),
      .cycle_o(cycle)
  );

  mbp_watchdog #(
      .DEFAULT_MAX_CYCLES(200_000)
  ) watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  // ==========================================================================
  // AXI4 driver and memory
  // ==========================================================================
  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  mbp_selftest_axi_master driver (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_o   (awid),
      .awaddr_o (awaddr),
      .awlen_o  (awlen),
      .awsize_o (awsize),
      .awburst_o(awburst),
      .awcache_o(awcache),
      .awprot_o (awprot),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .wlast_o  (wlast),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .bid_i    (bid),
      .bresp_i  (bresp),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .arid_o   (arid),
      .araddr_o (araddr),
      .arlen_o  (arlen),
      .arsize_o (arsize),
      .arburst_o(arburst),
      .arcache_o(arcache),
      .arprot_o (arprot),
      .arvalid_o(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rdata_i  (rdata),
      .rresp_i  (rresp),
      .rlast_i  (rlast),
      .rvalid_i (rvalid),
      .rready_o (rready)
  );

  mbp_axi_mem mem (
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

  // ==========================================================================
  // AXI4-Lite master and register slave
  // ==========================================================================
  logic [17:0] lite_awaddr;
  logic        lite_awvalid;
  logic        lite_awready;
  logic [31:0] lite_wdata;
  logic [ 3:0] lite_wstrb;
  logic        lite_wvalid;
  logic        lite_wready;
  logic [ 1:0] lite_bresp;
  logic        lite_bvalid;
  logic        lite_bready;
  logic [17:0] lite_araddr;
  logic        lite_arvalid;
  logic        lite_arready;
  logic [31:0] lite_rdata;
  logic [ 1:0] lite_rresp;
  logic        lite_rvalid;
  logic        lite_rready;
  logic        slave_stall = 1'b0;

  mbp_axil_master host (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .awaddr_o (lite_awaddr),
      .awvalid_o(lite_awvalid),
      .awready_i(lite_awready),
      .wdata_o  (lite_wdata),
      .wstrb_o  (lite_wstrb),
      .wvalid_o (lite_wvalid),
      .wready_i (lite_wready),
      .bresp_i  (lite_bresp),
      .bvalid_i (lite_bvalid),
      .bready_o (lite_bready),
      .araddr_o (lite_araddr),
      .arvalid_o(lite_arvalid),
      .arready_i(lite_arready),
      .rdata_i  (lite_rdata),
      .rresp_i  (lite_rresp),
      .rvalid_i (lite_rvalid),
      .rready_o (lite_rready)
  );

  mbp_selftest_reg_slave regs (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .stall_i  (slave_stall),
      .awaddr_i (lite_awaddr),
      .awvalid_i(lite_awvalid),
      .awready_o(lite_awready),
      .wdata_i  (lite_wdata),
      .wstrb_i  (lite_wstrb),
      .wvalid_i (lite_wvalid),
      .wready_o (lite_wready),
      .bresp_o  (lite_bresp),
      .bvalid_o (lite_bvalid),
      .bready_i (lite_bready),
      .araddr_i (lite_araddr),
      .arvalid_i(lite_arvalid),
      .arready_o(lite_arready),
      .rdata_o  (lite_rdata),
      .rresp_o  (lite_rresp),
      .rvalid_o (lite_rvalid),
      .rready_i (lite_rready)
  );

  // ==========================================================================
  // Stream source and interrupt monitor
  // ==========================================================================
  logic            [31:0] stream_data;
  logic                   stream_valid;
  logic                   stream_ready = 1'b1;
  logic                   irq_line = 1'b0;

  longint unsigned        ready_low_first = 0;
  longint unsigned        ready_low_last = 0;
  logic            [31:0] stream_seen         [$];

  mbp_axis_source #(
      .PERIOD_CYCLES(STREAM_PERIOD)
  ) source (
      .clk_i   (clk),
      .cycle_i (cycle),
      .tdata_o (stream_data),
      .tvalid_o(stream_valid),
      .tready_i(stream_ready)
  );

  mbp_irq_monitor irq_monitor (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cycle_i(cycle),
      .irq_i  (irq_line)
  );

  // tready is low in cycles ready_low_first to ready_low_last
  always @(posedge clk) begin
    stream_ready <= !(cycle + 1 >= ready_low_first && cycle + 1 <= ready_low_last);
    if (stream_valid && stream_ready) stream_seen.push_back(stream_data);
  end

  // ==========================================================================
  // Protocol checkers
  // ==========================================================================
  mbp_tb_handshake_checker #(
      .WIDTH(56),
      .NAME ("aw")
  ) check_aw (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (awvalid),
      .ready_i  (awready),
      .payload_i({awid, awaddr, awlen, awsize, awburst, awcache, awprot})
  );

  mbp_tb_handshake_checker #(
      .WIDTH(145),
      .NAME ("w")
  ) check_w (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (wvalid),
      .ready_i  (wready),
      .payload_i({wdata, wstrb, wlast})
  );

  mbp_tb_handshake_checker #(
      .WIDTH(6),
      .NAME("b"),
      .VALID_FROM_DUT(1'b1)
  ) check_b (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (bvalid),
      .ready_i  (bready),
      .payload_i({bid, bresp})
  );

  mbp_tb_handshake_checker #(
      .WIDTH(56),
      .NAME ("ar")
  ) check_ar (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (arvalid),
      .ready_i  (arready),
      .payload_i({arid, araddr, arlen, arsize, arburst, arcache, arprot})
  );

  mbp_tb_handshake_checker #(
      .WIDTH(135),
      .NAME("r"),
      .VALID_FROM_DUT(1'b1)
  ) check_r (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (rvalid),
      .ready_i  (rready),
      .payload_i({rid, rdata, rresp, rlast})
  );

  mbp_tb_handshake_checker #(
      .WIDTH(18),
      .NAME("lite aw"),
      .READY_FROM_DUT(1'b1)
  ) check_lite_aw (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (lite_awvalid),
      .ready_i  (lite_awready),
      .payload_i(lite_awaddr)
  );

  mbp_tb_handshake_checker #(
      .WIDTH(36),
      .NAME("lite w"),
      .READY_FROM_DUT(1'b1)
  ) check_lite_w (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (lite_wvalid),
      .ready_i  (lite_wready),
      .payload_i({lite_wdata, lite_wstrb})
  );

  mbp_tb_handshake_checker #(
      .WIDTH(2),
      .NAME("lite b"),
      .VALID_FROM_DUT(1'b1)
  ) check_lite_b (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (lite_bvalid),
      .ready_i  (lite_bready),
      .payload_i(lite_bresp)
  );

  mbp_tb_handshake_checker #(
      .WIDTH(18),
      .NAME("lite ar"),
      .READY_FROM_DUT(1'b1)
  ) check_lite_ar (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (lite_arvalid),
      .ready_i  (lite_arready),
      .payload_i(lite_araddr)
  );

  mbp_tb_handshake_checker #(
      .WIDTH(34),
      .NAME("lite r"),
      .VALID_FROM_DUT(1'b1)
  ) check_lite_r (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (lite_rvalid),
      .ready_i  (lite_rready),
      .payload_i({lite_rdata, lite_rresp})
  );

  // ==========================================================================
  // Reference memory
  // ==========================================================================
  logic [127:0] shadow[row_t];
  logic [31:0] random_state = 32'h2545_F491;
  string work_dir = "";

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) note_error($sformatf("selftest: %s", message));
  endfunction

  function automatic void model_write(input logic [31:0] addr, input int unsigned beats,
                                      input logic [31:0] tag, input logic [15:0] strb);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      row_t row;
      logic [127:0] data;
      logic [127:0] value;
      if (strb == '0) continue;
      row   = row_t'(addr >> 4) + row_t'(beat);
      data  = driver.pattern(addr + 16 * beat, tag);
      value = shadow.exists(row) ? shadow[row] : '0;
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        if (strb[byte_index]) value[8*byte_index+:8] = data[8*byte_index+:8];
      end
      shadow[row] = value;
    end
  endfunction

  function automatic logic [127:0] model_read(input logic [31:0] addr);
    row_t row = row_t'(addr >> 4);
    return shadow.exists(row) ? shadow[row] : '0;
  endfunction

  // Longest burst from addr that stays inside its 4 KiB page
  function automatic logic [7:0] fit_length(input logic [31:0] addr, input int unsigned len);
    int unsigned rows_left = (4096 - addr % 4096) / 16;
    return 8'(len + 1 > rows_left ? rows_left - 1 : len);
  endfunction

  function automatic void write_shadow_file(input string path, input row_t skip_row,
                                            input row_t wrong_row, input row_t extra_row);
    int   file = $fopen(path, "w");
    row_t previous;
    bit   first = 1'b1;
    if (file == 0) begin
      note_error($sformatf("selftest: cannot write %s", path));
      return;
    end
    $fdisplay(file, "// reference image");
    foreach (shadow[row]) begin
      if (row != skip_row) begin
        if (first || row != previous + 1) $fdisplay(file, "@%0h", row);
        $fdisplay(file, "%032h", row == wrong_row ? ~shadow[row] : shadow[row]);
        previous = row;
        first = 1'b0;
      end
    end
    if (extra_row != '0) $fdisplay(file, "@%0h %032h", extra_row, 128'h1);
    $fclose(file);
  endfunction

  // ==========================================================================
  // Phase 1: image files
  // ==========================================================================
  task automatic test_image_files();
    string path = {work_dir, "/selftest_image.hex"};
    string bad_path = {work_dir, "/selftest_bad.hex"};
    int file;
    logic [127:0] expected[4];

    expected[0] = 128'h0123_4567_89ab_cdef_0011_2233_4455_6677;
    expected[1] = 128'h1;
    expected[2] = 128'hffff_ffff_ffff_ffff_ffff_ffff_ffff_fffe;
    expected[3] = 128'hdead;

    file = $fopen(path, "w");
    if (file == 0) begin
      note_error($sformatf("selftest: cannot write %s", path));
      return;
    end
    $fdisplay(file, "// rows at 0x1000 // second comment");
    $fdisplay(file, "@100");
    $fdisplay(file, "0123_4567_89ab_cdef_0011_2233_4455_6677");
    $fdisplay(file, "1 ffffffffffffffffffffffffFFFFFFFE  ");
    $fdisplay(file, "/* a block");
    $fdisplay(file, "   comment */ @103 dead");
    $fclose(file);
    mem.load(path);
    for (int row = 0; row < 4; row++) begin
      check(mem.peek(REGION_IMAGE + 16 * row) === expected[row], $sformatf(
            "image row %0d is %h", row, mem.peek(REGION_IMAGE + 16 * row)));
      shadow[row_t'(REGION_IMAGE>>4)+row_t'(row)] = expected[row];
    end

    driver.clear_received();
    driver.read_burst(REGION_IMAGE, 8'd3);
    driver.wait_done();
    check(driver.r_received.size() == 4, "image read beat count");
    foreach (driver.r_received[beat]) begin
      check(driver.r_received[beat].data === expected[beat], $sformatf(
            "image read beat %0d is %h", beat, driver.r_received[beat].data));
      check(driver.r_received[beat].last == (beat == 3), "image read rlast");
    end

    file = $fopen(bad_path, "w");
    if (file == 0) begin
      note_error($sformatf("selftest: cannot write %s", bad_path));
      return;
    end
    $fdisplay(file, "@10 12G4");
    $fclose(file);
    expect_error("bad word '12G4'");
    mem.load(bad_path);
    expect_error("cannot open hex file");
    mem.load({work_dir, "/selftest_absent.hex"});
  endtask

  // ==========================================================================
  // Phase 2: random bursts under backpressure
  // ==========================================================================
  task automatic test_random_bursts();
    read_t reads[$];
    int unsigned beat_number = 0;

    mem.set_backpressure(30, 30, 30, 30, 30);
    driver.valid_gap   = 20;
    driver.ready_stall = 20;
    mem.clear_statistics();
    driver.clear_received();

    for (int burst = 0; burst < 40; burst++) begin
      logic [31:0] addr;
      logic [ 7:0] len;
      logic [15:0] strb;
      addr = REGION_RANDOM + 16 * (next_random() % 1024);
      len  = fit_length(addr, next_random() % 16);
      strb = burst % 5 == 4 ? 16'(next_random()) : '1;
      driver.write_burst(addr, len, 32'(burst), strb);
      model_write(addr, 32'(len) + 1, 32'(burst), strb);
    end
    driver.wait_done();
    check(driver.b_received.size() == 40, "random write response count");
    foreach (driver.b_received[index]) begin
      check(driver.b_received[index].resp == RESP_OKAY, "random write response");
    end

    for (int burst = 0; burst < 40; burst++) begin
      logic [31:0] addr;
      logic [ 7:0] len;
      addr = REGION_RANDOM + 16 * (next_random() % 1024);
      len  = fit_length(addr, next_random() % 16);
      reads.push_back('{addr, len});
      driver.read_burst(addr, len, 4'(burst));
    end
    driver.wait_done();

    foreach (reads[index]) begin
      for (int unsigned beat = 0; beat <= 32'(reads[index].len); beat++) begin
        if (beat_number >= driver.r_received.size()) begin
          note_error("selftest: random read data missing");
          return;
        end
        check(driver.r_received[beat_number].data === model_read(reads[index].addr + 16 * beat),
              $sformatf("random read %0d beat %0d data", index, beat));
        check(driver.r_received[beat_number].id == 4'(index), "random read id");
        check(driver.r_received[beat_number].resp == RESP_OKAY, "random read response");
        check(driver.r_received[beat_number].last == (beat == 32'(reads[index].len)),
              "random read rlast");
        beat_number++;
      end
    end
    check(beat_number == driver.r_received.size(), "random read beat count");
    check(mem.max_outstanding_writes >= 2 && mem.max_outstanding_reads >= 2, $sformatf(
          "random bursts overlapped only %0d writes and %0d reads",
          mem.max_outstanding_writes,
          mem.max_outstanding_reads
          ));
    $display("selftest: random bursts, at most %0d writes and %0d reads outstanding",
             mem.max_outstanding_writes, mem.max_outstanding_reads);
  endtask

  // ==========================================================================
  // Phase 3: outstanding limit
  // ==========================================================================
  task automatic test_outstanding_limit();
    mem.set_backpressure(0, 0, 0, 0, 0);
    driver.valid_gap   = 0;
    driver.ready_stall = 0;
    mem.clear_statistics();
    driver.clear_received();
    driver.hold_b = 1'b1;
    driver.hold_r = 1'b1;

    for (int burst = 0; burst < 20; burst++) begin
      driver.write_burst(REGION_LIMIT + 16 * burst, 8'd0, 32'(1000 + burst));
      model_write(REGION_LIMIT + 16 * burst, 1, 32'(1000 + burst), '1);
      driver.read_burst(REGION_RANDOM + 16 * burst, 8'd0);
    end
    clkrst.wait_cycles(200);

    check(mem.max_outstanding_writes == 16, $sformatf(
          "outstanding writes %0d, expected 16", mem.max_outstanding_writes));
    check(mem.max_outstanding_reads == 16, $sformatf(
          "outstanding reads %0d, expected 16", mem.max_outstanding_reads));
    check(mem.max_outstanding_total == 32, $sformatf(
          "outstanding bursts %0d, expected 32", mem.max_outstanding_total));
    check(driver.b_received.size() == 0 && driver.r_received.size() == 0,
          "responses passed a held ready");

    driver.hold_b = 1'b0;
    driver.hold_r = 1'b0;
    driver.wait_done();
    check(driver.b_received.size() == 20 && driver.r_received.size() == 20,
          "held bursts did not all complete");
    foreach (driver.r_received[beat]) begin
      check(driver.r_received[beat].data === model_read(REGION_RANDOM + 16 * beat), $sformatf(
            "held read %0d data", beat));
    end
  endtask

  // ==========================================================================
  // Phase 4: injected error responses
  // ==========================================================================
  task automatic test_error_injection();
    logic [1:0] expected_resp[$];
    logic [31:0] error_addr = REGION_ERROR + 32'h240;

    mem.set_backpressure(20, 20, 20, 20, 20);
    mem.clear_statistics();
    driver.clear_received();
    for (int row = 0; row < 64; row++) begin
      driver.write_burst(REGION_ERROR + 16 * row, 8'd0, 32'(2000 + row));
      model_write(REGION_ERROR + 16 * row, 1, 32'(2000 + row), '1);
    end
    driver.wait_done();
    driver.clear_received();

    // Fifth read beat from now: the second beat of the second burst
    mem.inject_read_error(5, RESP_SLVERR);
    driver.read_burst(REGION_ERROR, 8'd2);
    driver.read_burst(REGION_ERROR + 32'h100, 8'd3);
    driver.wait_done();
    check(driver.r_received.size() == 7, "error read beat count");
    foreach (driver.r_received[beat]) begin
      logic [31:0] addr;
      addr = beat < 3 ? REGION_ERROR + 16 * beat : REGION_ERROR + 32'h100 + 16 * (beat - 3);
      if (beat == 4) begin
        check(driver.r_received[beat].resp == RESP_SLVERR, "read beat 5 not SLVERR");
        check(driver.r_received[beat].data !== model_read(addr), "read beat 5 carried data");
      end else begin
        check(driver.r_received[beat].resp == RESP_OKAY, $sformatf("read beat %0d resp", beat));
        check(driver.r_received[beat].data === model_read(addr), $sformatf(
              "read beat %0d data", beat));
      end
    end

    // Second write response from now, and its burst is not written
    driver.clear_received();
    mem.inject_write_error(2, RESP_SLVERR);
    driver.write_burst(REGION_ERROR + 32'h400, 8'd1, 32'd3000);
    driver.write_burst(REGION_ERROR + 32'h420, 8'd1, 32'd3001);
    driver.write_burst(REGION_ERROR + 32'h440, 8'd1, 32'd3002);
    model_write(REGION_ERROR + 32'h400, 2, 32'd3000, '1);
    model_write(REGION_ERROR + 32'h440, 2, 32'd3002, '1);
    driver.wait_done();
    expected_resp = '{RESP_OKAY, RESP_SLVERR, RESP_OKAY};
    foreach (expected_resp[index]) begin
      check(driver.b_received[index].resp == expected_resp[index], $sformatf(
            "write response %0d is %0d", index, driver.b_received[index].resp));
    end
    check(!mem.row_exists(REGION_ERROR + 32'h420) && !mem.row_exists(REGION_ERROR + 32'h430),
          "burst with SLVERR was written");

    // Address error on both directions
    driver.clear_received();
    mem.inject_address_error(error_addr, RESP_DECERR);
    driver.read_burst(error_addr - 16, 8'd2);
    driver.write_burst(error_addr - 16, 8'd2, 32'd3003);
    driver.wait_done();
    check(driver.r_received.size() == 3 && driver.b_received.size() == 1,
          "address error response count");
    check(
        driver.r_received[0].resp == RESP_OKAY && driver.r_received[1].resp == RESP_DECERR &&
          driver.r_received[2].resp == RESP_OKAY,
        "address error read responses");
    check(driver.b_received[0].resp == RESP_DECERR, "address error write response");
    check(mem.peek(error_addr) === model_read(error_addr), "burst with DECERR was written");

    mem.clear_errors();
    driver.clear_received();
    driver.read_burst(error_addr, 8'd0);
    driver.wait_done();
    check(driver.r_received[0].resp == RESP_OKAY, "address error not cleared");
    check(mem.error_response_count == 4, $sformatf(
          "error response count %0d, expected 4", mem.error_response_count));
  endtask

  // ==========================================================================
  // Phase 5: protocol checks of the memory
  // ==========================================================================
  task automatic test_protocol_checks();
    mem.set_backpressure(0, 0, 0, 0, 0);
    driver.clear_received();

    expect_error("burst length 17 beats is over 16");
    driver.write_burst_raw(REGION_PROTOCOL, 8'd16, 32'd4000, '1, 17, 16);
    model_write(REGION_PROTOCOL, 17, 32'd4000, '1);
    driver.wait_done();

    expect_error("2 beats cross a 4 KiB boundary");
    driver.write_burst_raw(REGION_PROTOCOL + 32'hFF0, 8'd1, 32'd4001, '1, 2, 1);
    model_write(REGION_PROTOCOL + 32'hFF0, 2, 32'd4001, '1);
    driver.wait_done();

    expect_error("wlast before the last beat");
    driver.write_burst_raw(REGION_PROTOCOL + 32'h2000, 8'd3, 32'd4002, '1, 2, 1);
    model_write(REGION_PROTOCOL + 32'h2000, 2, 32'd4002, '1);
    driver.wait_done();

    expect_error("wlast low on the last beat");
    expect_error("write data beyond the burst");
    driver.write_burst_raw(REGION_PROTOCOL + 32'h3000, 8'd1, 32'd4003, '1, 3, 2);
    model_write(REGION_PROTOCOL + 32'h3000, 2, 32'd4003, '1);
    driver.wait_done();

    expect_error("size 3 is not 16 bytes");
    driver.read_burst(REGION_PROTOCOL, 8'd0, 4'd0, 3'd3);
    driver.wait_done();

    expect_error("burst type 2 is not INCR");
    driver.read_burst(REGION_PROTOCOL, 8'd0, 4'd0, 3'd4, 2'b10);
    driver.wait_done();

    expect_error("address not 16-byte aligned");
    driver.read_burst(REGION_PROTOCOL + 4, 8'd0);
    driver.wait_done();

    check(pending_expected_errors() == 0, "a protocol check of the memory did not fire");
    foreach (driver.b_received[index]) begin
      check(driver.b_received[index].resp == RESP_OKAY, "protocol test write response");
    end
  endtask

  // ==========================================================================
  // Phase 6: dump and compare
  // ==========================================================================
  task automatic test_dump_compare();
    string dump_path = {work_dir, "/selftest_dump.hex"};
    string expect_path = {work_dir, "/selftest_expect.hex"};
    string wrong_path = {work_dir, "/selftest_wrong.hex"};
    int unsigned mismatches;
    row_t first_row;
    row_t last_row;

    write_shadow_file(expect_path, '1, '1, '0);
    mem.compare(expect_path, mismatches);
    check(mismatches == 0, $sformatf("%0d rows differ from the reference", mismatches));

    mem.dump(dump_path);
    mem.compare(dump_path, mismatches);
    check(mismatches == 0, $sformatf("%0d rows differ from the dump", mismatches));

    void'(shadow.first(first_row));
    void'(shadow.last(last_row));
    write_shadow_file(wrong_path, first_row, last_row, 28'h0ff_ffff);
    expect_error("3 rows differ");
    mem.compare(wrong_path, mismatches);
    check(mismatches == 3, $sformatf("%0d rows differ from the altered reference", mismatches));
  endtask

  // ==========================================================================
  // Phase 7: AXI4-Lite master
  // ==========================================================================
  function automatic logic [31:0] lite_value(input int order_index, input int gap, input int word);
    return 32'(order_index * 256 + gap * 16 + word);
  endfunction

  task automatic test_lite_master();
    logic [31:0] data;
    longint unsigned target;
    write_order_e orders[3] = '{ORDER_TOGETHER, ORDER_AW_FIRST, ORDER_W_FIRST};

    foreach (orders[order_index]) begin
      for (int gap = 0; gap <= 3; gap += 3) begin
        host.set_write_order(orders[order_index]);
        host.set_max_gap(gap);
        for (int word = 0; word < 8; word++) begin
          host.write(18'h2_8000 + 18'(4 * word), lite_value(order_index, gap, word));
          case (orders[order_index])
            ORDER_TOGETHER: check(regs.aw_first_cycle == regs.w_first_cycle, "order both");
            ORDER_AW_FIRST: check(regs.aw_first_cycle < regs.w_first_cycle, "order aw first");
            default:        check(regs.w_first_cycle < regs.aw_first_cycle, "order w first");
          endcase
        end
        for (int word = 0; word < 8; word++) begin
          host.read_check(18'h2_8000 + 18'(4 * word), lite_value(order_index, gap, word));
        end
      end
    end
    host.set_write_order(ORDER_TOGETHER);
    host.set_max_gap(2);

    // Responses
    host.write(18'h2_0004, 32'h1, 4'hF, RESP_SLVERR);
    host.write(18'h3_0000, 32'h1, 4'hF, RESP_DECERR);
    host.write(18'h2_8000, 32'hFFFF_FFFF, 4'h3, RESP_SLVERR);
    host.read_check(18'h2_8000, lite_value(2, 3, 0));
    host.read(18'h0_0000, data, RESP_DECERR);
    host.read_check(18'h2_0000, 32'h5E1F_7E57);

    // Write and read together
    fork
      host.write(18'h2_801C, 32'hCAFE_0001);
      host.read_check(18'h2_8018, lite_value(2, 3, 6));
    join
    host.read_check(18'h2_801C, 32'hCAFE_0001);

    // Exact cycles
    target = cycle + 20;
    host.write_at(target, 18'h2_8004, 32'h0BAD_CAFE);
    check(regs.aw_first_cycle == target && regs.w_first_cycle == target, $sformatf(
          "exact write seen in cycle %0d, wanted %0d", regs.aw_first_cycle, target));
    target = cycle + 15;
    host.read_at(target, 18'h2_8004, data);
    check(regs.ar_first_cycle == target && data == 32'h0BAD_CAFE, "exact read");

    // The checks of the master fire
    expect_error("response 3, expected 0");
    host.write(18'h3_0000, 32'h0);
    expect_error("had already begun");
    clkrst.wait_until_cycle(cycle - 1);
    expect_error("found cycle");
    host.write_at(cycle - 2, 18'h2_8000, 32'h0);
    check(pending_expected_errors() == 0, "a check of the AXI4-Lite master did not fire");
    check(host.write_count > 0 && host.read_count > 0, "transaction counts");
  endtask

  // ==========================================================================
  // Phase 8: reset in mid-traffic
  // ==========================================================================
  task automatic test_reset_in_traffic();
    logic [1:0] resp;
    longint unsigned reset_cycle = cycle + 30;
    int unsigned aborts = host.abort_count;

    driver.clear_received();
    driver.hold_r = 1'b1;
    for (int burst = 0; burst < 3; burst++) driver.read_burst(REGION_RANDOM, 8'd3);
    slave_stall = 1'b1;

    fork
      host.try_write(18'h2_8008, 32'h1234_5678, 4'hF, resp);
      begin
        clkrst.reset_at(reset_cycle, 4);
        slave_stall = 1'b0;
      end
      host.write_at(reset_cycle + 4, 18'h2_800C, 32'h600D_0001);
    join

    check(host.abort_count == aborts + 1, "write in reset not cut off");
    check(clkrst.reset_assert_cycle == reset_cycle && clkrst.reset_release_cycle == reset_cycle + 4,
          "reset cycles");
    check(regs.aw_first_cycle == reset_cycle + 4, $sformatf(
          "first write after reset seen in cycle %0d", regs.aw_first_cycle));
    check(mem.outstanding_reads() == 0, "memory kept reads over reset");
    host.read_check(18'h2_800C, 32'h600D_0001);
    host.read_check(18'h2_8008, 32'h0);
    driver.hold_r = 1'b0;
    driver.clear_received();
  endtask

  // ==========================================================================
  // Phase 9: antenna source
  // ==========================================================================

  function automatic bit ready_at(input longint unsigned test_cycle);
    return !(test_cycle >= ready_low_first && test_cycle <= ready_low_last);
  endfunction

  task automatic check_stream(input longint unsigned start, input int unsigned samples,
                              input bit hold);
    longint unsigned offer = start;
    int unsigned accepted = 0;
    int unsigned missed = 0;
    // Acceptance cycle of each sample under the tready window, or 0 when lost
    for (int unsigned index = 0; index < samples; index++) begin
      longint unsigned nominal;
      longint unsigned taken;
      nominal = start + index * STREAM_PERIOD;
      taken   = 0;
      if (!hold || offer < nominal) offer = nominal;
      for (longint unsigned test_cycle = offer; test_cycle < offer + 100; test_cycle++) begin
        if (ready_at(test_cycle)) begin
          taken = test_cycle;
          break;
        end
        if (!hold && test_cycle == nominal + longint'(STREAM_PERIOD) - 1) break;
      end
      if (taken == 0 || taken > nominal + longint'(STREAM_PERIOD) - 1) begin
        check(missed < source.missed_index.size() && source.missed_index[missed] == longint'(index),
              $sformatf("sample %0d not recorded as missed", index));
        missed++;
      end
      if (taken != 0) begin
        check(
            accepted < source.accepted_index.size() &&
              source.accepted_index[accepted] == longint'(index) &&
              source.accepted_cycle[accepted] == taken,
            $sformatf("sample %0d not taken in cycle %0d", index, taken));
        check(accepted < stream_seen.size() && stream_seen[accepted] == {16'(index), ~16'(index)},
              $sformatf("sample %0d data", index));
        accepted++;
        offer = taken + 1;
      end
    end
    check(source.accepted_count == accepted && source.missed_count == missed, $sformatf(
          "stream counts %0d taken and %0d missed, expected %0d and %0d",
          source.accepted_count,
          source.missed_count,
          accepted,
          missed
          ));
  endtask

  task automatic test_stream_source();
    longint unsigned start;

    for (int mode = 0; mode < 2; mode++) begin
      bit hold;
      hold = mode == 1;
      source.clear_records();
      stream_seen.delete();
      source.set_hold_mode(hold);
      for (int index = 0; index < 12; index++) source.push({16'(index), ~16'(index)});
      start = cycle + 10;
      ready_low_first = start + 13;
      ready_low_last = start + 24;
      source.start(start);
      clkrst.wait_cycles(12 * STREAM_PERIOD + 40);
      check(source.idle(), "stream source not idle");
      check_stream(start, 12, hold);
      check(source.not_ready_count > 0 && source.missed_count > 0, "stream window had no effect");
      source.stop();
    end
  endtask

  // ==========================================================================
  // Phase 10: interrupt monitor
  // ==========================================================================
  task automatic test_irq_monitor();
    longint unsigned rise = cycle + 25;
    longint unsigned fall = rise + 7;

    irq_monitor.clear_records();
    irq_monitor.expect_no_irq(10);
    fork
      irq_monitor.wait_for_irq(50);
      begin
        clkrst.wait_until_cycle(rise);
        irq_line <= 1'b1;
      end
    join
    check(irq_monitor.rise_cycles.size() == 1 && irq_monitor.rise_cycles[0] == rise,
          "irq rise cycle");

    expect_error("where none was expected");
    irq_monitor.expect_no_irq(3);

    fork
      irq_monitor.wait_for_irq_low(50);
      begin
        clkrst.wait_until_cycle(fall);
        irq_line <= 1'b0;
      end
    join
    check(irq_monitor.fall_cycles.size() == 1 && irq_monitor.fall_cycles[0] == fall,
          "irq fall cycle");

    expect_error("no interrupt within 8 cycles");
    irq_monitor.wait_for_irq(8);
    check(pending_expected_errors() == 0, "a check of the interrupt monitor did not fire");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    // The image files go to a folder of the run, never to the working folder
    if (!$value$plusargs("selftest_dir=%s", work_dir)) begin
      $display("TEST FAILED: +selftest_dir=FOLDER is not given");
      $fatal(1, "no folder for the image files");
    end
    clkrst.assert_reset(8);

    test_image_files();
    test_random_bursts();
    test_outstanding_limit();
    test_error_injection();
    test_protocol_checks();
    test_dump_compare();
    test_lite_master();
    test_reset_in_traffic();
    test_stream_source();
    test_irq_monitor();

    clkrst.wait_cycles(10);
    if (pending_expected_errors() != 0) begin
      note_error($sformatf("%0d armed errors never fired", pending_expected_errors()));
    end
    $display("selftest: %0d expected errors seen, memory %0d write and %0d read bursts",
             expected_error_hits, mem.write_burst_count, mem.read_burst_count);
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", first_error);
      $fatal(1, "%0d errors", error_count);
    end
  end

endmodule
