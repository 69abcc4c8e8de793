// ============================================================================
// tb_ctl.sv  Controller unit testbench
// ============================================================================

module tb_ctl;
  timeunit 1ps; timeprecision 1ps;

  import mbp_pkg::*;

  localparam int unsigned PERIOD_PS = 2713;
  localparam int unsigned HIGH_PS = PERIOD_PS / 2;
  localparam int unsigned LOW_PS = PERIOD_PS - HIGH_PS;

  // Register pages the testbench answers
  localparam logic [3:0] PAGE_TB = 4'hF;
  localparam logic [16:0] DTCM_MARKER = 17'h1_1000;
  localparam logic [31:0] MARKER_VALUE = 32'h5EED_0001;
  localparam logic [16:0] ITCM_SCRATCH = 17'h0_FFF0;

  // Testbench page offsets
  localparam logic [11:0] TB_ALU_START_EVERY = 12'h000;
  localparam logic [11:0] TB_MAC_START_EVERY = 12'h004;
  localparam logic [11:0] TB_ALU_FAULT = 12'h008;
  localparam logic [11:0] TB_MAC_FAULT = 12'h00C;
  localparam logic [11:0] TB_ALU_PUSHES = 12'h010;
  localparam logic [11:0] TB_MAC_PUSHES = 12'h014;
  localparam logic [11:0] TB_ALU_PUSH_CYCLE = 12'h018;
  localparam logic [11:0] TB_MAC_PUSH_CYCLE = 12'h01C;
  localparam logic [11:0] TB_ALU_PUSH_DATA = 12'h020;
  localparam logic [11:0] TB_ALU_PUSH_OPERAND = 12'h024;
  localparam logic [11:0] TB_ALU_PUSH_INFO = 12'h028;
  localparam logic [11:0] TB_MAC_PUSH_INFO = 12'h02C;
  localparam logic [11:0] TB_ALU_START_CYCLE = 12'h030;
  localparam logic [11:0] TB_MAC_START_CYCLE = 12'h034;
  localparam logic [11:0] TB_MAC_PUSH_DATA = 12'h038;
  localparam logic [11:0] TB_MAC_PUSH_OPERAND = 12'h03C;
  localparam logic [11:0] TB_IRQ_EXT = 12'h040;
  localparam logic [11:0] TB_IRQ_ALLOW = 12'h044;
  localparam logic [11:0] TB_JOB_SAMPLE = 12'h048;
  localparam logic [11:0] TB_JOB_ENTRY = 12'h04C;
  localparam logic [11:0] TB_JOB_START_CYCLE = 12'h050;
  localparam logic [11:0] TB_CYCLE = 12'h054;
  localparam logic [11:0] TB_SCRATCH = 12'h058;
  localparam logic [11:0] TB_IRQ_EXT_AT = 12'h05C;
  localparam logic [11:0] TB_PRESENT = 12'h060;

  // ==========================================================================
  // Clock and resets
  // ==========================================================================
  logic   clk = 1'b0;
  logic   hard_rst_n = 1'b0;
  logic   core_hold = 1'b1;
  logic   core_rst_n = 1'b0;
  logic   core_in_reset;
  longint cycle;

  initial begin
    forever begin
      #(HIGH_PS) clk = 1'b1;
      #(LOW_PS) clk = 1'b0;
    end
  end

  // The core reset is registered, as the top makes it from CORE_RST. It
  // starts asserted, so a random start of the whole testbench begins in reset.
  always @(posedge clk) begin
    core_rst_n <= hard_rst_n && !core_hold;
  end

  assign core_in_reset = !core_rst_n;

  // Cycle 0 is the first cycle after the core reset ends, as for mcycle
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  mbp_regbus_if regbus ();
  mbp_vq_if alu_vq ();
  mbp_vq_if mac_vq ();
  mbp_job_if job ();

  logic        alu_present = 1'b1;
  logic        mac_present = 1'b1;
  logic        cgen_present = 1'b1;
  logic        bfly_present = 1'b1;

  logic        host_req = 1'b0;
  logic        host_we = 1'b0;
  logic [16:0] host_addr = '0;
  logic [31:0] host_wdata = '0;
  logic [ 3:0] host_wstrb = '0;
  logic [31:0] host_rdata;

  mbp_ctl u_dut (
      .clk_i           (clk),
      .rst_ni          (core_rst_n),
      .hard_rst_ni     (hard_rst_n),
      .core_in_reset_i (core_in_reset),
      .alu_present_i   (alu_present),
      .mac_present_i   (mac_present),
      .cgen_present_i  (cgen_present),
      .bfly_present_i  (bfly_present),
      .regbus          (regbus),
      .alu_vq          (alu_vq),
      .mac_vq          (mac_vq),
      .job             (job),
      .host_tcm_req_i  (host_req),
      .host_tcm_we_i   (host_we),
      .host_tcm_addr_i (host_addr),
      .host_tcm_wdata_i(host_wdata),
      .host_tcm_wstrb_i(host_wstrb),
      .host_tcm_rdata_o(host_rdata)
  );

  // ==========================================================================
  // Error log
  // ==========================================================================
  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    $display("tb_ctl: cycle %0d: ERROR %s", cycle, message);
  endfunction

  // ==========================================================================
  // Scenario of the reference model, read from +stimulus=FILE
  // ==========================================================================
  localparam int unsigned MAX_EVENTS = 64;

  logic                     scenario = 1'b0;
  logic        [31:0]       alu_op_cycles = 16;
  logic        [31:0]       alu_cfg_cycles = 1;
  logic        [31:0]       alu_elements = 0;
  logic        [31:0]       mac_op_cycles = 16;
  logic        [31:0]       mac_cfg_cycles = 1;
  logic        [31:0]       mac_elements = 0;

  longint                   ext_cycle            [MAX_EVENTS];
  logic                     ext_value            [MAX_EVENTS];
  int unsigned              ext_count = 0;
  longint                   allow_cycle          [MAX_EVENTS];
  logic                     allow_value          [MAX_EVENTS];
  int unsigned              allow_count = 0;

  logic        [ 7:0][31:0] alu_fault_sets;
  longint                   alu_fault_clears     [         8];
  int unsigned              alu_windows = 0;
  logic        [ 7:0][31:0] mac_fault_sets;
  longint                   mac_fault_clears     [         8];
  int unsigned              mac_windows = 0;

  longint                   job_due              [MAX_EVENTS];
  logic        [15:0]       job_entries          [MAX_EVENTS];
  int unsigned              job_count = 0;
  int unsigned              job_index;

  logic        [31:0]       read_addr            [MAX_EVENTS];
  logic        [31:0]       read_value           [MAX_EVENTS];
  logic                     read_used            [MAX_EVENTS];
  int unsigned              read_count = 0;
  logic        [31:0]       refuse_addr          [        16];
  logic                     refuse_write         [        16];
  int unsigned              refuse_count = 0;

  logic                     scenario_ext;
  logic                     scenario_allow;
  logic                     scenario_alu_faulted;
  logic                     scenario_mac_faulted;
  logic        [31:0]       regbus_full_addr;

  // Levels in force in this cycle
  always_comb begin
    scenario_ext         = 1'b0;
    scenario_allow       = 1'b1;
    scenario_alu_faulted = 1'b0;
    scenario_mac_faulted = 1'b0;
    for (int i = 0; i < MAX_EVENTS; i++) begin
      if (i < ext_count && ext_cycle[i] <= cycle) scenario_ext = ext_value[i];
      if (i < allow_count && allow_cycle[i] <= cycle) scenario_allow = allow_value[i];
    end
    for (int w = 0; w < 8; w++) begin
      if (w < alu_windows && longint'(alu_fault_sets[w]) <= cycle &&
          (alu_fault_clears[w] < 0 || cycle < alu_fault_clears[w])) begin
        scenario_alu_faulted = 1'b1;
      end
      if (w < mac_windows && longint'(mac_fault_sets[w]) <= cycle &&
          (mac_fault_clears[w] < 0 || cycle < mac_fault_clears[w])) begin
        scenario_mac_faulted = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Vector queues
  // ==========================================================================
  logic        [31:0] alu_start_every;
  logic        [31:0] mac_start_every;
  logic        [31:0] alu_fault_at;
  logic        [31:0] mac_fault_at;
  logic               alu_fault_armed;
  logic               mac_fault_armed;
  logic               alu_fault_clear;
  logic               mac_fault_clear;

  logic        [31:0] alu_pushes;
  logic        [31:0] mac_pushes;
  logic        [31:0] alu_push_cycle;
  logic        [31:0] mac_push_cycle;
  vinstr_t            alu_last;
  vinstr_t            mac_last;
  logic        [31:0] alu_start_cycle;
  logic        [31:0] mac_start_cycle;
  logic        [ 2:0] alu_level;
  logic        [ 2:0] mac_level;
  int unsigned        alu_bad_pushes;
  int unsigned        mac_bad_pushes;

  tb_ctl_vq u_alu_queue (
      .clk_i               (clk),
      .rst_ni              (core_rst_n),
      .cycle_i             (cycle),
      .vq                  (alu_vq),
      .start_every_i       (alu_start_every),
      .fault_set_i         (alu_fault_armed && (cycle + 1 == longint'(alu_fault_at))),
      .fault_clear_i       (alu_fault_clear),
      .scenario_i          (scenario),
      .op_cycles_i         (alu_op_cycles),
      .cfg_cycles_i        (alu_cfg_cycles),
      .elements_per_cycle_i(alu_elements),
      .scenario_faulted_i  (scenario_alu_faulted),
      .fault_windows_i     (alu_windows),
      .fault_cycles_i      (alu_fault_sets),
      .push_count_o        (alu_pushes),
      .last_push_cycle_o   (alu_push_cycle),
      .last_instr_o        (alu_last),
      .last_start_cycle_o  (alu_start_cycle),
      .level_o             (alu_level),
      .bad_push_count_o    (alu_bad_pushes)
  );

  tb_ctl_vq u_mac_queue (
      .clk_i               (clk),
      .rst_ni              (core_rst_n),
      .cycle_i             (cycle),
      .vq                  (mac_vq),
      .start_every_i       (mac_start_every),
      .fault_set_i         (mac_fault_armed && (cycle + 1 == longint'(mac_fault_at))),
      .fault_clear_i       (mac_fault_clear),
      .scenario_i          (scenario),
      .op_cycles_i         (mac_op_cycles),
      .cfg_cycles_i        (mac_cfg_cycles),
      .elements_per_cycle_i(mac_elements),
      .scenario_faulted_i  (scenario_mac_faulted),
      .fault_windows_i     (mac_windows),
      .fault_cycles_i      (mac_fault_sets),
      .push_count_o        (mac_pushes),
      .last_push_cycle_o   (mac_push_cycle),
      .last_instr_o        (mac_last),
      .last_start_cycle_o  (mac_start_cycle),
      .level_o             (mac_level),
      .bad_push_count_o    (mac_bad_pushes)
  );

  function automatic logic [31:0] push_info(input vinstr_t instr);
    return {instr.pc, 1'b0, 3'(instr.vclass), instr.mods, instr.func};
  endfunction

  // Push log in the reference model's format, without its start column
  int    push_file = 0;
  string push_name;

  initial begin
    if ($value$plusargs("push_log=%s", push_name)) begin
      push_file = $fopen(push_name, "w");
    end
  end

  always @(posedge clk) begin
    if (core_rst_n && push_file != 0) begin
      if (alu_vq.push) begin
        $fwrite(push_file, "%0d alu %0d %0d %0d %08x %08x %08x\n", cycle, alu_vq.instr.vclass,
                alu_vq.instr.func, alu_vq.instr.mods, alu_vq.instr.data, alu_vq.instr.operand, {
                16'd0, alu_vq.instr.pc});
      end
      if (mac_vq.push) begin
        $fwrite(push_file, "%0d mac %0d %0d %0d %08x %08x %08x\n", cycle, mac_vq.instr.vclass,
                mac_vq.instr.func, mac_vq.instr.mods, mac_vq.instr.data, mac_vq.instr.operand, {
                16'd0, mac_vq.instr.pc});
      end
    end
  end

  // ==========================================================================
  // Register bus slave
  // ==========================================================================
  logic [31:0] h2c_msg         [MBX_WORDS];
  logic [31:0] c2h_msg         [MBX_WORDS];
  logic [31:0] c2h_bells;
  logic [31:0] scratch;
  logic        irq_ext;
  logic        irq_allow;
  logic [31:0] irq_ext_at;
  logic        irq_ext_armed;
  logic [31:0] job_sample;
  logic [15:0] job_entry;
  logic        job_pending;
  logic [31:0] job_start_cycle;
  logic [31:0] end_code;

  logic [ 3:0] page;
  logic [11:0] offset;
  logic        reg_err;
  logic [31:0] reg_value;

  assign page             = regbus.addr[15:12];
  assign regbus_full_addr = {16'h0002, regbus.addr};
  assign offset           = regbus.addr[11:0];

  // err answers in the request cycle, read data follows in the next one
  always_comb begin
    reg_err   = 1'b0;
    reg_value = '0;
    unique case (page)
      PAGE_GLB: begin
        unique case (offset)
          GLB_ID:     reg_value = GLB_ID_VALUE;
          GLB_BUILD:  reg_value = 32'h7;
          GLB_CTRL:   reg_err = regbus.we;
          GLB_STATUS: reg_value = {29'd0, mac_vq.faulted, alu_vq.faulted, 1'b0};
          default:    reg_err = 1'b1;
        endcase
      end
      PAGE_MBX: begin
        if (offset < MBX_C2H_MSG0) begin
          reg_value = h2c_msg[offset[3:2]];
        end else if (offset < MBX_H2C_BELL) begin
          reg_value = c2h_msg[offset[3:2]];
        end else if (offset != MBX_H2C_BELL && offset != MBX_C2H_BELL) begin
          reg_err = 1'b1;
        end
      end
      PAGE_TB: begin
        unique case (offset)
          TB_ALU_START_EVERY: reg_value = alu_start_every;
          TB_MAC_START_EVERY: reg_value = mac_start_every;
          TB_ALU_FAULT: reg_value = {31'd0, alu_vq.faulted};
          TB_MAC_FAULT: reg_value = {31'd0, mac_vq.faulted};
          TB_ALU_PUSHES: reg_value = alu_pushes;
          TB_MAC_PUSHES: reg_value = mac_pushes;
          TB_ALU_PUSH_CYCLE: reg_value = alu_push_cycle;
          TB_MAC_PUSH_CYCLE: reg_value = mac_push_cycle;
          TB_ALU_PUSH_DATA: reg_value = alu_last.data;
          TB_ALU_PUSH_OPERAND: reg_value = alu_last.operand;
          TB_ALU_PUSH_INFO: reg_value = push_info(alu_last);
          TB_MAC_PUSH_INFO: reg_value = push_info(mac_last);
          TB_ALU_START_CYCLE: reg_value = alu_start_cycle;
          TB_MAC_START_CYCLE: reg_value = mac_start_cycle;
          TB_MAC_PUSH_DATA: reg_value = mac_last.data;
          TB_MAC_PUSH_OPERAND: reg_value = mac_last.operand;
          TB_IRQ_EXT: reg_value = {31'd0, irq_ext};
          TB_IRQ_ALLOW: reg_value = {31'd0, irq_allow};
          TB_JOB_SAMPLE: reg_value = job_sample;
          TB_JOB_ENTRY: reg_value = {16'd0, job_entry};
          TB_JOB_START_CYCLE: reg_value = job_start_cycle;
          TB_CYCLE: reg_value = 32'(cycle);
          TB_SCRATCH: reg_value = scratch;
          TB_IRQ_EXT_AT: reg_value = irq_ext_at;
          TB_PRESENT: reg_value = {28'd0, bfly_present, cgen_present, mac_present, alu_present};
          default: reg_err = 1'b1;
        endcase
      end
      default: reg_err = 1'b1;
    endcase
    // A scenario refuses what it lists and reads its values, other
    // registers answer zero
    if (scenario && page != PAGE_MBX) begin
      reg_err   = 1'b0;
      reg_value = '0;
    end
    if (scenario) begin
      for (int i = 0; i < MAX_EVENTS; i++) begin
        if (i < read_count && read_addr[i] == regbus_full_addr && !read_used[i]) begin
          reg_value = read_value[i];
          break;
        end
      end
    end
    if (scenario) begin
      for (int i = 0; i < 16; i++) begin
        if (i < refuse_count && refuse_addr[i] == regbus_full_addr && refuse_write[i] == regbus.we) begin
          reg_err = 1'b1;
        end
      end
    end
    if (!regbus.req) begin
      reg_err = 1'b0;
    end
  end

  assign regbus.err = reg_err;

  always_ff @(posedge clk) begin
    if (regbus.req && !regbus.we && !reg_err) begin
      regbus.rdata <= reg_value;
    end
  end

  // A read takes the next value listed for its address, the last one repeats
  always @(posedge clk) begin
    if (!core_rst_n) begin
      for (int i = 0; i < MAX_EVENTS; i++) begin
        read_used[i] <= 1'b0;
      end
    end else if (scenario && regbus.req && !regbus.we && !reg_err) begin
      int first;
      first = -1;
      for (int i = 0; i < MAX_EVENTS; i++) begin
        if (i < read_count && read_addr[i] == regbus_full_addr && !read_used[i]) begin
          if (first < 0) begin
            first = i;
          end else begin
            read_used[first] <= 1'b1;
            break;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      for (int i = 0; i < MBX_WORDS; i++) begin
        c2h_msg[i] <= '0;
        h2c_msg[i] <= 32'h4832_4300 + 32'(i);
      end
      c2h_bells       <= '0;
      scratch         <= '0;
      alu_start_every <= 32'd1;
      mac_start_every <= 32'd1;
      alu_fault_at    <= '0;
      mac_fault_at    <= '0;
      alu_fault_armed <= 1'b0;
      mac_fault_armed <= 1'b0;
      irq_ext         <= 1'b0;
      irq_allow       <= 1'b1;
      irq_ext_at      <= '0;
      irq_ext_armed   <= 1'b0;
      job_sample      <= '0;
      job_entry       <= '0;
      job_pending     <= 1'b0;
      job_start_cycle <= '0;
      end_code        <= '0;
    end else begin
      if (alu_fault_armed && cycle + 1 == longint'(alu_fault_at)) begin
        alu_fault_armed <= 1'b0;
      end
      if (mac_fault_armed && cycle + 1 == longint'(mac_fault_at)) begin
        mac_fault_armed <= 1'b0;
      end
      if (irq_ext_armed && cycle + 1 == longint'(irq_ext_at)) begin
        irq_ext       <= 1'b1;
        irq_ext_armed <= 1'b0;
      end
      if (job.start) begin
        job_pending     <= 1'b0;
        job_start_cycle <= 32'(cycle);
      end

      if (regbus.req && regbus.we && !reg_err) begin
        unique case (page)
          PAGE_MBX: begin
            if (offset >= MBX_C2H_MSG0 && offset < MBX_H2C_BELL) begin
              c2h_msg[offset[3:2]] <= regbus.wdata;
              if (offset == MBX_C2H_MSG0 && regbus.wdata != 0) begin
                end_code <= regbus.wdata;
              end
            end else if (offset == MBX_C2H_BELL) begin
              c2h_bells <= c2h_bells + 1;
            end
          end
          PAGE_TB: begin
            unique case (offset)
              TB_ALU_START_EVERY: alu_start_every <= regbus.wdata;
              TB_MAC_START_EVERY: mac_start_every <= regbus.wdata;
              TB_ALU_FAULT: begin
                alu_fault_at    <= 32'(cycle) + regbus.wdata;
                alu_fault_armed <= (regbus.wdata >= 2);
              end
              TB_MAC_FAULT: begin
                mac_fault_at    <= 32'(cycle) + regbus.wdata;
                mac_fault_armed <= (regbus.wdata >= 2);
              end
              TB_IRQ_EXT:         irq_ext <= regbus.wdata[0];
              TB_IRQ_ALLOW:       irq_allow <= regbus.wdata[0];
              TB_IRQ_EXT_AT: begin
                irq_ext_at    <= 32'(cycle) + regbus.wdata;
                irq_ext_armed <= (regbus.wdata >= 2);
              end
              TB_JOB_SAMPLE: begin
                job_sample  <= 32'(cycle) + regbus.wdata;
                job_pending <= 1'b1;
              end
              TB_JOB_ENTRY:       job_entry <= regbus.wdata[15:0];
              TB_SCRATCH:         scratch <= regbus.wdata;
              default:            ;
            endcase
          end
          default: ;
        endcase
      end
    end
  end

  // A write of 0 or 1 to a fault register clears that cluster's fault
  assign alu_fault_clear = regbus.req && regbus.we && !reg_err && page == PAGE_TB &&
      offset == TB_ALU_FAULT && regbus.wdata < 2;
  assign mac_fault_clear = regbus.req && regbus.we && !reg_err && page == PAGE_TB &&
      offset == TB_MAC_FAULT && regbus.wdata < 2;

  // ==========================================================================
  // Trigger and interrupt sources
  // ==========================================================================

  // The start pulse comes 6 cycles after the sample, or once the controller waits
  assign job.start = core_rst_n && job.wfi_wait && (scenario ?
      (job_index < job_count && cycle >= job_due[job_index]) :
      (job_pending && cycle >= longint'(job_sample) + 6));
  assign job.entry = scenario ? job_entries[job_index] : job_entry;
  assign job.irq_ext = scenario ? scenario_ext : irq_ext;
  assign job.irq_allow = scenario ? scenario_allow : irq_allow;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      job_index <= 0;
    end else if (scenario && job.start) begin
      job_index <= job_index + 1;
    end
  end

  // ==========================================================================
  // Timing checks against the pipeline's retire port
  // ==========================================================================
  longint        expect_entry_cycle = -1;
  logic   [15:0] started_entry;
  logic          first_retire_seen;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      first_retire_seen  <= 1'b0;
      expect_entry_cycle <= -1;
    end else begin
      // The first instruction is fetched in cycle 0 and retires in cycle 5
      if (!first_retire_seen && u_dut.wb_valid_q) begin
        first_retire_seen <= 1'b1;
        if (cycle != 5 || u_dut.wb_pc_q != 32'd0) begin
          fail($sformatf(
               "first retire at cycle %0d pc %08x, expected cycle 5 pc 0", cycle, u_dut.wb_pc_q));
        end
      end

      // A job's first instruction is in EX 3 cycles after the start pulse
      if (job.start) begin
        expect_entry_cycle <= cycle + 5;
        started_entry      <= job.entry;
      end
      if (cycle == expect_entry_cycle) begin
        if (!u_dut.wb_valid_q || u_dut.wb_pc_q != {16'd0, started_entry[15:2], 2'b00}) begin
          fail($sformatf("job entry %04x not retired in cycle %0d", started_entry, cycle));
        end
      end
    end
  end

  // ==========================================================================
  // Host port tasks, called at a falling edge and returning at one
  // ==========================================================================
  task automatic host_write(input logic [16:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe);
    host_req   = 1'b1;
    host_we    = 1'b1;
    host_addr  = addr;
    host_wdata = data;
    host_wstrb = strobe;
    @(negedge clk);
    host_req = 1'b0;
    host_we  = 1'b0;
    if (!addr[16] && strobe != 4'hF) begin
      @(negedge clk);
    end
  endtask

  task automatic host_read(input logic [16:0] addr, output logic [31:0] data);
    host_req  = 1'b1;
    host_we   = 1'b0;
    host_addr = addr;
    @(negedge clk);
    host_req = 1'b0;
    @(negedge clk);
    data = host_rdata;
  endtask

  task automatic host_check(input logic [16:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    host_read(addr, data);
    if (data !== expected) begin
      fail($sformatf("host read %05x gave %08x, expected %08x", addr, data, expected));
    end
  endtask

  // Reads a $readmemh word image and writes it through the host port
  task automatic load_image(input string name, input logic [16:0] base, input int max_words,
                            output int words);
    int           file;
    string        line;
    logic  [31:0] word;
    words = 0;
    file  = $fopen(name, "r");
    if (file == 0) begin
      fail($sformatf("cannot open image %s", name));
      return;
    end
    while (!$feof(
        file
    )) begin
      line = "";
      if ($fgets(line, file) == 0) begin
        break;
      end
      if ($sscanf(line, "%h", word) == 1) begin
        if (words >= max_words) begin
          fail($sformatf("image %s is larger than its TCM", name));
          break;
        end
        host_write(base + 17'(4 * words), word, 4'hF);
        words++;
      end
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Host accesses during a core reset
  // ==========================================================================
  task automatic host_reset_checks(input logic [31:0] first_word);
    @(negedge clk);
    host_check(17'h0_0000, first_word);
    host_write(ITCM_SCRATCH, 32'h1122_3344, 4'hF);
    host_write(ITCM_SCRATCH, 32'h00AA_5500, 4'b0010);
    host_check(ITCM_SCRATCH, 32'h1122_5544);
    host_write(ITCM_SCRATCH, 32'hCC00_0000, 4'b1000);
    host_write(ITCM_SCRATCH, 32'h0000_0000, 4'hF);
    host_write(DTCM_MARKER + 17'd4, 32'hA1B2_C3D4, 4'hF);
    host_write(DTCM_MARKER + 17'd4, 32'h0000_EE00, 4'b0010);
    host_check(DTCM_MARKER + 17'd4, 32'hA1B2_EED4);
    host_write(DTCM_MARKER, MARKER_VALUE, 4'hF);
  endtask

  // ==========================================================================
  // Scenario reader, one event a line
  // ==========================================================================
  task automatic read_stimulus(input string name);
    int            file;
    string         line;
    string         word;
    string         label;
    longint        first;
    longint        second;
    longint        third;
    logic   [31:0] address;
    logic   [31:0] value;
    file = $fopen(name, "r");
    if (file == 0) begin
      fail($sformatf("cannot open stimulus %s", name));
      return;
    end
    scenario = 1'b1;
    while (!$feof(
        file
    )) begin
      line = "";
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "end") break;
      if (word == "queue" && $sscanf(
              line, "%s %s %d %d %d", word, label, first, second, third
          ) == 5) begin
        if (label == "alu") begin
          alu_op_cycles  = 32'(first);
          alu_cfg_cycles = 32'(second);
          alu_elements   = 32'(third);
        end else begin
          mac_op_cycles  = 32'(first);
          mac_cfg_cycles = 32'(second);
          mac_elements   = 32'(third);
        end
      end else if (word == "job" && $sscanf(
              line, "%s %d %h %d", word, first, value, second
          ) == 4) begin
        job_due[job_count]     = first;
        job_entries[job_count] = value[15:0];
        job_count++;
      end else if (word == "irq_ext" && $sscanf(line, "%s %d %d", word, first, second) == 3) begin
        ext_cycle[ext_count] = first;
        ext_value[ext_count] = (second != 0);
        ext_count++;
      end else if (word == "irq_allow" && $sscanf(line, "%s %d %d", word, first, second) == 3) begin
        allow_cycle[allow_count] = first;
        allow_value[allow_count] = (second != 0);
        allow_count++;
      end else if (word == "fault" && $sscanf(
              line, "%s %s %d %d", word, label, first, second
          ) == 4) begin
        if (label == "alu") begin
          alu_fault_sets[alu_windows]   = 32'(first);
          alu_fault_clears[alu_windows] = second;
          alu_windows++;
        end else begin
          mac_fault_sets[mac_windows]   = 32'(first);
          mac_fault_clears[mac_windows] = second;
          mac_windows++;
        end
      end else if (word == "reg" && $sscanf(line, "%s %h %h", word, address, value) == 3) begin
        read_addr[read_count]  = address;
        read_value[read_count] = value;
        read_count++;
      end else if (word == "regfault" && $sscanf(line, "%s %h %s", word, address, label) == 3) begin
        refuse_addr[refuse_count]  = address;
        refuse_write[refuse_count] = (label == "write");
        refuse_count++;
      end else begin
        fail($sformatf("cannot read stimulus line '%s'", line));
      end
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  string         itcm_name;
  string         stimulus_name;
  string         dtcm_name;
  int            itcm_words;
  int            dtcm_words;
  longint        max_cycles;
  longint        waited;
  longint        reset_at;
  int            reset_length;
  logic   [31:0] first_word;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("core_reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("core_reset_length=%d", reset_length)) reset_length = 20;
    if ($test$plusargs("no_alu")) alu_present = 1'b0;
    if ($test$plusargs("no_mac")) mac_present = 1'b0;
    if ($test$plusargs("no_cgen")) cgen_present = 1'b0;
    if ($test$plusargs("no_bfly")) bfly_present = 1'b0;
    if ($value$plusargs("stimulus=%s", stimulus_name)) read_stimulus(stimulus_name);

    repeat (8) @(posedge clk);
    hard_rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);

    // Load while the core is held in reset
    if (!$value$plusargs("itcm=%s", itcm_name)) begin
      fail("no +itcm= image");
    end else begin
      load_image(itcm_name, 17'h0_0000, 16384 - 16, itcm_words);
      for (int i = 0; i < 16; i++) begin
        host_write(17'(4 * (itcm_words + i)), 32'h0000_0013, 4'hF);
      end
    end
    for (int i = 0; i < 2048; i++) begin
      host_write(17'h1_0000 + 17'(4 * i), 32'h0, 4'hF);
    end
    if ($value$plusargs("dtcm=%s", dtcm_name)) begin
      load_image(dtcm_name, 17'h1_0000, 2048, dtcm_words);
    end
    host_read(17'h0_0000, first_word);
    @(posedge clk);

    if (errors == 0) begin
      core_hold <= 1'b0;
      waited = 0;
      while (end_code == 0 && waited < max_cycles) begin
        @(posedge clk);
        waited++;

        // Core reset in the middle of the program, with host accesses during it
        if (reset_at >= 0 && core_rst_n && cycle == reset_at) begin
          core_hold <= 1'b1;
          repeat (2) @(posedge clk);
          host_reset_checks(first_word);
          repeat (reset_length) @(posedge clk);
          core_hold <= 1'b0;
          reset_at = -1;
        end
      end
      repeat (8) @(posedge clk);

      if (end_code == 0) begin
        fail($sformatf("no end code after %0d cycles", max_cycles));
      end else if (end_code != 1) begin
        fail($sformatf("program failed with code %08x", end_code));
      end
    end

    $display("tb_ctl: %0d ALU pushes, %0d MAC pushes, %0d cycles", alu_pushes, mac_pushes, cycle);
    if (push_file != 0) $fclose(push_file);
    if (errors == 0 && alu_bad_pushes == 0 && mac_bad_pushes == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("tb_ctl: %0d errors", errors);
    end
    $finish;
  end

endmodule
