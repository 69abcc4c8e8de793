// ============================================================================
// mbp_cmac_tb.sv  MAC datapath testbench driven by case files
// ============================================================================

`timescale 1ns / 1ps

module mbp_cmac_tb;
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
  import mbp_cmac_pkg::*;

  localparam int unsigned FEED_DELAY = 5;
  localparam int unsigned MAX_LEN = VLEN_MAX;
  localparam int unsigned DRAIN_CYCLES = 16;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  typedef struct packed {
    logic                               valid;
    vstep_t                             step;
    logic [MAC_LANES-1:0]               mask;
    logic [MAC_LANES-1:0][SAMPLE_W-1:0] a;
    logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] b;
  } feed_t;

  feed_t                   feed_now;
  feed_t                   feed_q        [FEED_DELAY];
  vstep_t                  step;
  vstore_t                 store;
  logic    [MAC_LANES-1:0] acc_ovf;
  logic    [MAC_LANES-1:0] acc_ovf_clear;
  logic                    fifo_req;
  logic                    fifo_we;
  logic    [  PAGE_AW-1:0] fifo_offset;
  logic    [     XLEN-1:0] fifo_wdata;
  logic                    fifo_hit;
  logic    [     XLEN-1:0] fifo_rdata;
  logic                    irq_fifo;
  logic                    flush;

  // The lane feed follows the decided step by the load path's five cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < FEED_DELAY; i++) feed_q[i] <= '0;
    end else begin
      feed_q[0] <= feed_now;
      for (int unsigned i = 1; i < FEED_DELAY; i++) feed_q[i] <= feed_q[i-1];
    end
  end

  always_comb begin
    step       = feed_now.step;
    step.valid = feed_now.valid;
  end

  // The MAC load path takes the read data of each step from ports that
  // return the feed's words in the capture cycle, and forms the lane operands
  // with the datapath's twiddles
  localparam int unsigned CAPTURE = FEED_DELAY - 2;

  logic                                                        lane_valid;
  vstep_t                                                      lane_step;
  step_codes_t                                                 lane_codes;
  logic        [                  MAC_LANES-1:0]               lane_mask;
  logic        [                  MAC_LANES-1:0][SAMPLE_W-1:0] lane_x;
  logic        [                  SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_y;
  logic        [                  SUBBLOCKS-1:0][    IQ_W-1:0] lane_cross;
  logic        [              BFLY_PER_STEP-1:0][SAMPLE_W-1:0] lane_bfly_a;
  logic        [mbp_cmac_pkg::TWIDDLE_READS-1:0][SAMPLE_W-1:0] twiddle;
  vstore_t                                                     load_store;
  logic                                                        refused;
  logic        [                    ITCM_AW-1:0]               refused_pc;
  logic                                                        reads_left;

  mbp_bank_if port_a ();
  mbp_bank_if port_b ();
  mbp_bank_if port_s ();
  mbp_code_if no_code ();

  assign no_code.present = 1'b0;
  assign no_code.chip    = '0;

  assign port_a.rvalid   = feed_q[CAPTURE].valid;
  assign port_a.rcount   = feed_q[CAPTURE].step.count;
  assign port_a.rdata    = feed_q[CAPTURE].a;
  assign port_a.refused  = 1'b0;
  assign port_b.rvalid   = feed_q[CAPTURE].valid && feed_q[CAPTURE].step.use_b;
  assign port_b.rcount   = feed_q[CAPTURE].step.count;
  assign port_b.rdata    = feed_q[CAPTURE].b;
  assign port_b.refused  = 1'b0;
  assign port_s.rvalid   = 1'b0;
  assign port_s.rcount   = '0;
  assign port_s.rdata    = '0;
  assign port_s.refused  = 1'b0;
  assign load_store      = '0;

  mbp_vlsu #(
      .LANES       (MAC_LANES),
      .MAC_OPERANDS(1'b1)
  ) u_load (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .step_i      (step),
      .flush_i     (flush),
      .halt_i      (1'b0),
      .port_a      (port_a),
      .port_b      (port_b),
      .port_s      (port_s),
      .code        (no_code),
      .lane_valid_o(lane_valid),
      .lane_step_o (lane_step),
      .lane_codes_o(lane_codes),
      .lane_mask_o (lane_mask),
      .lane_a_o    (lane_x),
      .lane_b_o    (lane_y),
      .lane_cross_o(lane_cross),
      .twiddle_i   (twiddle),
      .lane_c_o    (lane_bfly_a),
      .store_i     (load_store),
      .refused_o   (refused),
      .refused_pc_o(refused_pc),
      .reads_left_o(reads_left)
  );

  mbp_cmac #(
      .HAS_BUTTERFLY(1'b1)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .step_i         (step),
      .lane_valid_i   (lane_valid),
      .lane_step_i    (lane_step),
      .lane_mask_i    (lane_mask),
      .lane_a_i       (lane_x),
      .lane_b_i       (lane_y),
      .lane_cross_i   (lane_cross),
      .lane_bfly_a_i  (lane_bfly_a),
      .twiddle_o      (twiddle),
      .store_o        (store),
      .acc_ovf_clear_i(acc_ovf_clear),
      .acc_ovf_o      (acc_ovf),
      .fifo_req_i     (fifo_req),
      .fifo_we_i      (fifo_we),
      .fifo_offset_i  (fifo_offset),
      .fifo_wdata_i   (fifo_wdata),
      .fifo_hit_o     (fifo_hit),
      .fifo_rdata_o   (fifo_rdata),
      .irq_fifo_o     (irq_fifo)
  );

  // ==========================================================================
  // Result log
  // ==========================================================================
  int    results = 0;
  int    drops = 0;
  string dir;

  always @(negedge clk) begin
    if (rst_n && store.valid && results != 0) begin
      $fwrite(results, "store %0d %0d", store.open, store.count);
      for (int unsigned i = 0; i < 32'(store.count); i++) $fwrite(results, " %08h", store.data[i]);
      $fwrite(results, "\n");
    end
    if (rst_n && irq_fifo) drops++;
  end

  // ==========================================================================
  // Register access and steps
  // ==========================================================================
  task automatic reg_access(input logic write, input logic [PAGE_AW-1:0] offset,
                            input logic [XLEN-1:0] wdata, output logic [XLEN-1:0] rdata);
    @(negedge clk);
    fifo_req    = 1'b1;
    fifo_we     = write;
    fifo_offset = offset;
    fifo_wdata  = wdata;
    @(negedge clk);
    if (!fifo_hit) $error("tb: offset %h not taken by the result FIFO", offset);
    fifo_req = 1'b0;
    fifo_we  = 1'b0;
    rdata    = fifo_rdata;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      feed_now.valid = 1'b0;
    end
  endtask

  logic [     SAMPLE_W-1:0] words_a           [MAX_LEN];
  logic [     SAMPLE_W-1:0] words_b           [MAX_LEN];
  logic [  DEMAP_AMP_W-1:0] demap_amp = '0;
  logic [DEMAP_SHIFT_W-1:0] demap_shift = '0;
  logic [         IQ_W-1:0] demap_weight = '0;

  task automatic run_op(input int unsigned kind, input logic conj, input logic clear,
                        input logic [XLEN-1:0] operand, input int unsigned log_e,
                        input int unsigned interval, input int unsigned period,
                        input int unsigned post_shift, input int unsigned length);
    int unsigned per_step;
    int unsigned index;
    int unsigned phase;
    logic        dumped;
    logic        quad;
    logic        demap;
    quad     = (kind == MAC_BFLY4);
    demap    = (kind == MAC_DEMAP);
    per_step = quad ? 2 : 1 << log_e;
    index    = 0;
    phase    = 0;
    dumped   = 1'b0;
    while (index < length) begin
      int unsigned count;
      feed_t       feed;
      count                   = (length - index < per_step) ? length - index : per_step;
      feed                    = '0;
      feed.valid              = 1'b1;
      feed.step.op            = 7'(kind);
      feed.step.conj          = conj;
      feed.step.clear         = clear && (index == 0);
      feed.step.first         = (index == 0);
      feed.step.last          = (index + count == length);
      feed.step.count         = 3'(count);
      feed.step.index         = quad ? VLEN_W'(index / 2) : VLEN_W'(index);
      feed.step.operand       = operand[VOPND_THR_W-1:0];
      feed.step.bfly_base     = operand[BFLY_BASE_LSB+:TWIDDLE_AW];
      feed.step.shift         = POST_SHIFT_W'(post_shift);
      feed.step.log_c         = 2'd2;
      // Streams that allow the step, paired for the radix-4 butterfly
      feed.step.desc_a.stride = STRIDE_W'(1);
      feed.step.desc_b.stride = STRIDE_W'(1);
      if (quad) begin
        feed.step.desc_a.mode = amode_e'(2'd3);
        feed.step.desc_b.mode = amode_e'(2'd3);
        feed.step.desc_a.span = SPAN_W'(2);
        feed.step.desc_b.span = SPAN_W'(2);
      end
      feed.step.pc = ITCM_AW'(index);
      feed.step.store = (kind == MAC_CMUL) || (kind == MAC_BFLY) || (kind == MAC_COPY) || quad || demap;
      feed.step.use_b = (kind == MAC_CMAC) || (kind == MAC_CMUL) || (kind == MAC_BFLY) || quad ||
                        (demap && !operand[VOPND_DEMAP_WCONST]);
      feed.step.demap_amp = demap_amp;
      feed.step.demap_shift = demap_shift;
      feed.step.demap_weight = demap_weight;
      phase += count;
      if ((period != 0) && ((kind == MAC_CMAC) || (kind == MAC_MAG2)) && (phase == period)) begin
        feed.step.dump      = 1'b1;
        feed.step.dump_open = !dumped;
        dumped              = 1'b1;
        phase               = 0;
      end
      for (int unsigned i = 0; i < count; i++) begin
        feed.mask[i] = 1'b1;
        feed.a[i]    = words_a[index+i];
        feed.b[i]    = words_b[index+i];
      end
      @(negedge clk);
      feed_now = feed;
      index += count;
      if (interval > 1) idle(interval - 1);
    end
    idle(1);
  endtask

  // ==========================================================================
  // Case file
  // ==========================================================================
  initial begin
    int               cases;
    string            word;
    logic  [XLEN-1:0] data;
    feed_now      = '0;
    acc_ovf_clear = '0;
    fifo_req      = 1'b0;
    fifo_we       = 1'b0;
    fifo_offset   = '0;
    fifo_wdata    = '0;
    flush         = 1'b0;

    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "tb: +cases=DIR missing");
    cases = $fopen({dir, "/cases.txt"}, "r");
    if (cases == 0) $fatal(1, "tb: cannot open %s/cases.txt", dir);
    results = $fopen({dir, "/results.txt"}, "w");

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    while ($fscanf(
        cases, "%s", word
    ) == 1) begin
      case (word)
        "op": begin
          int unsigned kind;
          int unsigned conj;
          int unsigned clear;
          int unsigned log_e;
          int unsigned interval;
          int unsigned period;
          int unsigned post_shift;
          int unsigned length;
          int unsigned gap;
          logic [XLEN-1:0] operand;
          void'($fscanf(
              cases,
              "%d %d %d %h %d %d %d %d %d %d",
              kind,
              conj,
              clear,
              operand,
              log_e,
              interval,
              period,
              post_shift,
              length,
              gap
          ));
          for (int unsigned n = 0; n < length; n++) begin
            void'($fscanf(cases, "%h %h", words_a[n], words_b[n]));
          end
          run_op(kind, conj[0], clear[0], operand, log_e, interval, period, post_shift, length);
          idle(gap);
        end
        "demap": begin
          int unsigned amp;
          int unsigned shift;
          logic [IQ_W-1:0] weight;
          void'($fscanf(cases, "%d %d %h", amp, shift, weight));
          demap_amp    = DEMAP_AMP_W'(amp);
          demap_shift  = DEMAP_SHIFT_W'(shift);
          demap_weight = weight;
        end
        "fifo": begin
          int unsigned reads;
          logic [XLEN-1:0] maximum;
          void'($fscanf(cases, "%d", reads));
          idle(DRAIN_CYCLES);
          repeat (reads) begin
            reg_access(1'b0, VMAC_RES_MAX, '0, maximum);
            reg_access(1'b0, VMAC_RES_INDEX, '0, data);
            $fwrite(results, "fifo %08h %03h\n", maximum, data);
          end
        end
        "status": begin
          idle(DRAIN_CYCLES);
          reg_access(1'b0, VMAC_RES_STATUS, '0, data);
          $fwrite(results, "status %0d %0d drops %0d\n", data[3:0], data[8], drops);
          reg_access(1'b1, VMAC_RES_STATUS, 32'h100, data);
          drops = 0;
        end
        "ovf": begin
          idle(DRAIN_CYCLES);
          $fwrite(results, "ovf %0h\n", acc_ovf);
          @(negedge clk);
          acc_ovf_clear = '1;
          @(negedge clk);
          acc_ovf_clear = '0;
        end
        default: $fatal(1, "tb: unknown case word %s", word);
      endcase
    end

    idle(DRAIN_CYCLES);
    $fclose(results);
    results = 0;
    $display("TEST PASSED (results written; the check script compares them)");
    $finish;
  end

endmodule
