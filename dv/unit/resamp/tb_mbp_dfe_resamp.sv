// ============================================================================
// tb_mbp_dfe_resamp.sv  Resampler testbench against the Farrow formulas
// ============================================================================

module tb_mbp_dfe_resamp;
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;

  localparam int unsigned MAX_INPUTS = 1 << 14;
  localparam longint ONE = 64'h1_0000_0000;
  localparam longint HALF = 64'h8000_0000;
  localparam int unsigned FIRST_LATENCY = 8;
  localparam int unsigned SECOND_DELAY = 3;

  // Cubic bound of the specification, in LSB per part
  localparam real CUBIC_BOUND = 1.65;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Resampler under test
  // ==========================================================================
  logic                clear;
  logic                enable;
  logic [        31:0] step;
  logic [        31:0] tau0;
  logic                in_valid;
  logic [SAMPLE_W-1:0] in_data;
  logic                start;
  logic                busy;
  logic                out_valid;
  logic [SAMPLE_W-1:0] out_data;
  logic [        31:0] time_int;
  logic [        31:0] time_frac;

  mbp_dfe_resamp u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .enable_i   (enable),
      .step_i     (step),
      .tau0_i     (tau0),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .start_o    (start),
      .busy_o     (busy),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .time_int_o (time_int),
      .time_frac_o(time_frac)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  typedef struct {
    longint              start;
    longint              ready;
    logic [SAMPLE_W-1:0] data;
  } expect_t;

  // Outputs started and not yet ready, in order
  expect_t                    pending         [         $];

  logic        [SAMPLE_W-1:0] history         [MAX_INPUTS];
  int unsigned                received;
  longint                     tau;
  longint                     cycle;
  int unsigned                error_count;
  int unsigned                outputs_checked;
  int unsigned                pair_count;
  int unsigned                skip_count;
  int unsigned                saturated_count;
  int unsigned                whole_count;
  int unsigned                tie_count;
  int unsigned                flush_count;
  int unsigned                step_writes;

  function automatic void fail(input string message);
    error_count++;
    if (error_count < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic longint part_of(input longint index, input bit upper);
    logic signed [IQ_W-1:0] part;
    if (index < 0) return 0;
    part = upper ? history[index][SAMPLE_W-1-:IQ_W] : history[index][IQ_W-1:0];
    return longint'(part);
  endfunction

  // Farrow form of the cubic, every step exact, floors as arithmetic shifts
  function automatic logic [IQ_W-1:0] farrow(input longint a, input longint b, input longint c,
                                             input longint d, input longint fraction);
    longint u;
    longint d3;
    longint d2;
    longint d1;
    longint s2;
    longint s1;
    longint m;
    longint product;
    longint quotient;
    longint remainder;
    longint z;
    u         = fraction >> 14;
    d3        = -a + 3 * b - 3 * c + d;
    d2        = 3 * a - 6 * b + 3 * c;
    d1        = -2 * a - 3 * b + 6 * c - d;
    s2        = d2 + ((d3 * u) >>> 18);
    s1        = d1 + ((s2 * u) >>> 18);
    m         = (4 * u) / 3;
    product   = s1 * m;
    quotient  = product >>> 21;
    remainder = product - (quotient <<< 21);
    if (remainder > (1 << 20) || (remainder == (1 << 20) && quotient[0])) begin
      quotient++;
    end
    if (remainder == (1 << 20)) tie_count++;
    z = b + quotient;
    if (z > 32767) z = 32767;
    if (z < -32768) z = -32768;
    return z[IQ_W-1:0];
  endfunction

  // Lagrange weights at positions -1, 0, 1 and 2, written apart from the
  // Farrow form as an independent bound check
  function automatic real lagrange(input longint a, input longint b, input longint c,
                                   input longint d, input real mu);
    return real'(a) * (-mu * (mu - 1.0) * (mu - 2.0) / 6.0) +
        real'(b) * ((mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0) +
        real'(c) * (-(mu + 1.0) * mu * (mu - 2.0) / 2.0) + real'(d) * ((mu + 1.0) * mu * (mu - 1.0) / 6.0);
  endfunction

  function automatic logic [IQ_W-1:0] interpolate(input longint index, input longint fraction,
                                                  input bit upper);
    longint a;
    longint b;
    longint c;
    longint d;
    logic signed [IQ_W-1:0] z;
    real exact;
    a     = part_of(index - 1, upper);
    b     = part_of(index, upper);
    c     = part_of(index + 1, upper);
    d     = part_of(index + 2, upper);
    z     = farrow(a, b, c, d, fraction);
    exact = lagrange(a, b, c, d, real'(fraction) / real'(ONE));
    if (exact > 32766.0 || exact < -32767.0) begin
      saturated_count++;
    end else if ((real'(z) - exact > CUBIC_BOUND) || (exact - real'(z) > CUBIC_BOUND)) begin
      fail($sformatf("output %0d from exact cubic %f", z, exact));
    end
    if (fraction >> 14 == 0) whole_count++;
    return z;
  endfunction

  // A filter output completes every output whose time has y(i+2) in reach
  task automatic take_filter_output();
    int unsigned outputs;
    outputs = 0;
    history[received] = in_data;
    while ((tau >> 32) + 2 == longint'(received)) begin
      expect_t entry;
      longint  index;
      longint  fraction;
      if (outputs == 2) begin
        fail("a filter output completes a third output");
        break;
      end
      index       = tau >> 32;
      fraction    = tau & (ONE - 1);
      entry.start = cycle + 1 + SECOND_DELAY * outputs;
      entry.ready = cycle + FIRST_LATENCY + SECOND_DELAY * outputs;
      entry.data  = {interpolate(index, fraction, 1'b1), interpolate(index, fraction, 1'b0)};
      pending.push_back(entry);
      tau += HALF + longint'(step);
      outputs++;
    end
    if (outputs == 2) pair_count++;
    if (outputs == 0) skip_count++;
    received++;
    if (received == MAX_INPUTS) begin
      fail("input history full");
      received = 0;
    end
  endtask

  // Outputs and time of one cycle, then the model steps past it
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
    end else begin
      logic                expect_start;
      logic                expect_busy;
      logic                expect_valid;
      logic [SAMPLE_W-1:0] expect_data;
      logic [        31:0] expect_int;
      logic [        31:0] expect_frac;
      expect_start = 1'b0;
      expect_busy  = 1'b0;
      expect_valid = 1'b0;
      expect_data  = 'x;
      foreach (pending[n]) begin
        if (pending[n].start == cycle) expect_start = 1'b1;
        if (pending[n].start <= cycle && cycle <= pending[n].ready) expect_busy = 1'b1;
        if (pending[n].ready == cycle) begin
          expect_valid = 1'b1;
          expect_data  = pending[n].data;
        end
      end
      if (clear) begin
        if (expect_busy) flush_count++;
        expect_start = 1'b0;
        expect_busy  = 1'b0;
        expect_valid = 1'b0;
      end
      if (clear || !enable) begin
        expect_int  = '0;
        expect_frac = tau0;
      end else begin
        expect_int  = 32'(tau >> 32);
        expect_frac = 32'(tau);
      end

      if (start !== expect_start) fail($sformatf("start %b, expected %b", start, expect_start));
      if (busy !== expect_busy) fail($sformatf("busy %b, expected %b", busy, expect_busy));
      if (out_valid !== expect_valid) begin
        fail($sformatf("valid %b, expected %b", out_valid, expect_valid));
      end else if (expect_valid) begin
        if (out_data !== expect_data) begin
          fail($sformatf("output %h, expected %h", out_data, expect_data));
        end
        outputs_checked++;
      end
      if (time_int !== expect_int || time_frac !== expect_frac) begin
        fail($sformatf("time %h.%h, expected %h.%h", time_int, time_frac, expect_int, expect_frac));
      end

      while (pending.size() > 0 && pending[0].ready <= cycle) begin
        void'(pending.pop_front());
      end
      if (clear) begin
        pending.delete();
        received = 0;
        tau      = longint'(tau0);
      end else if (!enable) begin
        tau = longint'(tau0);
      end else if (in_valid) begin
        take_filter_output();
      end
      cycle++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  typedef enum int unsigned {
    GAP_SIX,
    GAP_NEAR,
    GAP_SPARSE,
    GAP_IRREGULAR
  } gap_e;

  typedef enum int unsigned {
    DATA_RANDOM,
    DATA_EXTREME,
    DATA_TONE,
    DATA_SMALL
  } data_e;

  logic [31:0] special_steps[6] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h7FFF_FFFF,
      32'h8000_0001,
      32'hFFFF_FFFF,
      32'h4000_0000
  };

  real tone_phase;
  real tone_rate;

  // Inputs change half a cycle after the edge, away from the flops
  task automatic tick();
    @(posedge clk);
    #0.5;
  endtask

  function automatic logic [IQ_W-1:0] extreme_part();
    int unsigned pick;
    pick = $urandom_range(0, 5);
    case (pick)
      0, 1:    return 16'h7FFF;
      2, 3:    return 16'h8000;
      4:       return 16'h0000;
      default: return 16'($urandom_range(0, 2) - 1);
    endcase
  endfunction

  function automatic logic [SAMPLE_W-1:0] next_sample(input data_e mode);
    logic signed [IQ_W-1:0] upper;
    logic signed [IQ_W-1:0] lower;
    case (mode)
      DATA_EXTREME: begin
        upper = extreme_part();
        lower = extreme_part();
      end
      DATA_TONE: begin
        upper = IQ_W'($rtoi(32767.0 * $cos(tone_phase)));
        lower = IQ_W'($rtoi(32767.0 * $sin(tone_phase)));
        tone_phase += tone_rate;
      end
      DATA_SMALL: begin
        upper = IQ_W'($urandom_range(0, 400) - 200);
        lower = IQ_W'($urandom_range(0, 400) - 200);
      end
      default: begin
        upper = IQ_W'($urandom());
        lower = IQ_W'($urandom());
      end
    endcase
    return {upper, lower};
  endfunction

  // The irregular mix is mostly six apart, with sevens and some long gaps
  function automatic int unsigned next_gap(input gap_e mode);
    int unsigned pick;
    pick = $urandom_range(0, 19);
    case (mode)
      GAP_SIX:    return 6;
      GAP_NEAR:   return $urandom_range(6, 9);
      GAP_SPARSE: return $urandom_range(6, 40);
      default: begin
        if (pick < 5) return 7;
        if (pick < 7) return $urandom_range(8, 30);
        return 6;
      end
    endcase
  endfunction

  function automatic logic [31:0] random_step();
    return ($urandom_range(0, 1) == 0) ? special_steps[$urandom_range(0, 5)] : $urandom();
  endfunction

  // A reset of a few cycles with a new start time
  task automatic channel_reset(input logic [31:0] start_time, input int unsigned length = 3);
    clear = 1'b1;
    in_valid = 1'b0;
    repeat (length) begin
      tau0 = $urandom();
      tick();
    end
    tau0 = start_time;
    tick();
    clear = 1'b0;
    tone_phase = 0.0;
    tone_rate = 0.05 + 0.9 * real'($urandom_range(0, 1000)) / 1000.0;
  endtask

  // Filter outputs at the given spacing, with STEP rewritten now and then
  task automatic stream(input int unsigned count, input gap_e gap_mode, input data_e data_mode,
                        input int unsigned step_rate = 0);
    repeat (count) begin
      int unsigned gap;
      gap = next_gap(gap_mode);
      in_valid = 1'b1;
      in_data = next_sample(data_mode);
      for (int unsigned c = 0; c < gap; c++) begin
        if (step_rate != 0 && $urandom_range(1, step_rate) == 1) begin
          step = random_step();
          step_writes++;
        end
        tick();
        in_valid = 1'b0;
        in_data  = $urandom();
      end
    end
  endtask

  task automatic drain();
    repeat (16) tick();
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // floor(4u / 3) of the scale, over every fraction
  task automatic scale_sweep();
    for (int unsigned u = 0; u < (1 << RS_MU_W); u++) begin
      if (longint'(rs_scale(RS_MU_W'(u))) != (4 * longint'(u)) / 3) begin
        fail($sformatf("scale of %0d is %0d", u, rs_scale(RS_MU_W'(u))));
      end
    end
  endtask

  task automatic ratio_cases();
    foreach (special_steps[s]) begin
      for (int g = 0; g < 4; g++) begin
        step = special_steps[s];
        channel_reset(($urandom_range(0, 3) == 0) ? 32'h0 : $urandom());
        stream(120, gap_e'(g), data_e'((s + g) % 4));
        drain();
      end
    end
    repeat (6) begin
      step = $urandom();
      channel_reset($urandom());
      stream(150, gap_e'($urandom_range(0, 3)), data_e'($urandom_range(0, 3)));
      drain();
    end
  endtask

  // A start time just below a whole filter output and one at 1 - 2^-32
  task automatic edge_times();
    step = 32'h0;
    channel_reset(32'hFFFF_FFFF);
    stream(60, GAP_SIX, DATA_RANDOM);
    drain();
    step = 32'hFFFF_FFFF;
    channel_reset(32'hFFFF_C000);
    stream(60, GAP_IRREGULAR, DATA_EXTREME);
    drain();
  endtask

  // At r = 1 the fraction stays put. mu = 3/4 makes m = 2^18 and mu = 3/8
  // makes m = 2^17, so that many products end exactly half-way.
  task automatic rounding_ties();
    step = 32'h8000_0000;
    channel_reset(32'hC000_0000);
    stream(200, GAP_IRREGULAR, DATA_RANDOM);
    channel_reset(32'h6000_0000);
    stream(200, GAP_SIX, DATA_SMALL);
    drain();
  endtask

  task automatic step_changes();
    step = random_step();
    channel_reset($urandom());
    stream(500, GAP_IRREGULAR, DATA_RANDOM, 8);
    stream(300, GAP_SIX, DATA_TONE, 3);
    stream(200, GAP_SPARSE, DATA_EXTREME, 20);
    drain();
  endtask

  // Resets at every distance from the last filter output, from the same
  // cycle to past the ready cycle of its second output
  task automatic reset_midstream();
    for (int unsigned delay = 0; delay < 14; delay++) begin
      step = special_steps[delay%6];
      channel_reset($urandom(), 1 + delay % 3);
      stream(12, GAP_IRREGULAR, DATA_RANDOM);
      in_valid = 1'b1;
      in_data  = next_sample(DATA_RANDOM);
      if (delay == 0) begin
        clear = 1'b1;
        tick();
      end else begin
        tick();
        in_valid = 1'b0;
        repeat (delay - 1) tick();
      end
      channel_reset($urandom(), 1 + delay % 2);
      stream(20, GAP_NEAR, DATA_RANDOM, 10);
    end
    drain();
  endtask

  // A disabled resampler makes nothing and shows its start time
  task automatic disabled_case();
    clear  = 1'b1;
    enable = 1'b0;
    tick();
    clear = 1'b0;
    stream(20, GAP_SIX, DATA_RANDOM);
    repeat (5) begin
      tau0 = $urandom();
      tick();
    end
    clear = 1'b1;
    tick();
    enable = 1'b1;
    channel_reset($urandom());
  endtask

  // Two filter outputs five cycles apart right after a reset complete nothing,
  // so only the spacing check reacts
  task automatic spacing_check_case();
    channel_reset($urandom());
    mbp_tb_pkg::expect_error("filter outputs closer than six cycles");
    in_valid = 1'b1;
    in_data  = $urandom();
    tick();
    in_valid = 1'b0;
    repeat (4) tick();
    in_valid = 1'b1;
    tick();
    in_valid = 1'b0;
    channel_reset($urandom());
    if (mbp_tb_pkg::pending_expected_errors() != 0) begin
      fail("the spacing check did not fire");
    end
  endtask

  initial begin
    error_count     = 0;
    outputs_checked = 0;
    pair_count      = 0;
    skip_count      = 0;
    saturated_count = 0;
    whole_count     = 0;
    tie_count       = 0;
    flush_count     = 0;
    step_writes     = 0;
    received        = 0;
    tau             = 0;
    clear           = 1'b1;
    enable          = 1'b1;
    step            = '0;
    tau0            = '0;
    in_valid        = 1'b0;
    in_data         = '0;
    tone_phase      = 0.0;
    tone_rate       = 0.1;
    rst_n           = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;

    scale_sweep();
    ratio_cases();
    edge_times();
    rounding_ties();
    step_changes();
    reset_midstream();
    disabled_case();
    spacing_check_case();
    ratio_cases();
    drain();

    if (pair_count == 0 || skip_count == 0 || saturated_count == 0 || whole_count == 0 ||
        tie_count == 0 || flush_count == 0 || step_writes == 0) begin
      fail($sformatf(
           "cases not reached: %0d pairs, %0d skips, %0d saturated",
           pair_count,
           skip_count,
           saturated_count
           ));
      fail($sformatf(
           "cases not reached: %0d whole, %0d ties, %0d flushed, %0d step writes",
           whole_count,
           tie_count,
           flush_count,
           step_writes
           ));
    end
    error_count += mbp_tb_pkg::error_count;
    if (error_count == 0 && outputs_checked > 0) begin
      $display("TEST PASSED (%0d outputs, %0d pairs, %0d saturated, %0d ties)", outputs_checked,
               pair_count, saturated_count, tie_count);
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
