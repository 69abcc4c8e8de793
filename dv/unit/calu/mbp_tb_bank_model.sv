// ============================================================================
// mbp_tb_bank_model.sv  Behavioural banks behind ports A, B and S
// ============================================================================

module mbp_tb_bank_model
  import mbp_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] cycle_i,

    mbp_bank_if.bank_side port_a,
    mbp_bank_if.bank_side port_b,
    mbp_bank_if.bank_side port_s
);

  localparam int unsigned PORTS = 3;
  localparam int unsigned WORDS = NUM_BANKS * BANK_SAMPLES;

  // ==========================================================================
  // Contents and ownership
  // ==========================================================================
  logic [SAMPLE_W-1:0] mem[WORDS];
  logic [NUM_BANKS-1:0] owned = '1;
  int unsigned revoke_cycle[NUM_BANKS];
  int unsigned step_errors = 0;

  initial begin
    for (int b = 0; b < NUM_BANKS; b++) revoke_cycle[b] = 32'hFFFF_FFFF;
  end

  function automatic bit bank_owned(input int bank, input int unsigned cycle);
    return owned[bank] && (cycle < revoke_cycle[bank]);
  endfunction

  // ==========================================================================
  // Stream address generation
  // ==========================================================================
  stream_desc_t stream_desc [PORTS];
  int unsigned  stream_bank [PORTS];
  int unsigned  stream_index[PORTS];

  function automatic int unsigned element_offset(input stream_desc_t desc, input int unsigned n);
    int stride;
    int span;
    int low;
    int reversed;
    stride = int'(signed'(desc.stride));
    case (desc.mode)
      AMODE_CIRC: begin
        int rel;
        rel = (int'(desc.offset) - int'(desc.cbase) + int'(n) * stride) % int'(desc.clen);
        if (rel < 0) rel += int'(desc.clen);
        return int'(desc.cbase) + rel;
      end
      AMODE_BITREV: begin
        span     = int'(desc.span);
        low      = int'(n) % (1 << span);
        reversed = 0;
        for (int bit_index = 0; bit_index < span; bit_index++) begin
          if (low & (1 << bit_index)) reversed |= 1 << (span - 1 - bit_index);
        end
        return (int'(desc.offset) + reversed + int'(n) - low) & (BANK_SAMPLES - 1);
      end
      default: return (int'(desc.offset) + int'(n) * stride) & (BANK_SAMPLES - 1);
    endcase
  endfunction

  // ==========================================================================
  // Steps enter at p+1, are refused at p+2 and return data at p+3
  // ==========================================================================
  typedef struct {
    bit                                 valid;
    bit                                 refused;
    bit                                 write;
    logic [2:0]                         count;
    logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] data;
  } stage_t;

  stage_t stage1[PORTS];
  stage_t stage2[PORTS];
  stage_t stage3[PORTS];

  always @(posedge clk_i) begin
    bit                                         req     [    PORTS];
    bit                                         open    [    PORTS];
    bit                                         write   [    PORTS];
    int unsigned                                bank    [    PORTS];
    stream_desc_t                               desc    [    PORTS];
    logic         [          2:0]               count   [    PORTS];
    logic         [SUBBLOCKS-1:0][SAMPLE_W-1:0] wdata   [    PORTS];
    int                                         entering[NUM_BANKS];

    req   = '{port_a.req, port_b.req, port_s.req};
    open  = '{port_a.open, port_b.open, port_s.open};
    write = '{port_a.write, port_b.write, port_s.write};
    bank  = '{port_a.bank, port_b.bank, port_s.bank};
    desc  = '{port_a.desc, port_b.desc, port_s.desc};
    count = '{port_a.count, port_b.count, port_s.count};
    wdata = '{port_a.wdata, port_b.wdata, port_s.wdata};
    for (int b = 0; b < NUM_BANKS; b++) entering[b] = 0;

    for (int p = 0; p < PORTS; p++) begin
      stage3[p] <= stage2[p];
      stage2[p] <= stage1[p];
      stage1[p] <= '{valid: 1'b0, refused: 1'b0, write: 1'b0, count: '0, data: '0};
    end

    if (rst_ni) begin
      for (int p = 0; p < PORTS; p++) begin
        if (req[p]) begin
          stage_t                      entry;
          int unsigned                 offsets[SUBBLOCKS];
          bit          [SUBBLOCKS-1:0] used;
          entry = '{valid: 1'b1, refused: 1'b0, write: write[p], count: count[p], data: '0};
          if (open[p]) begin
            stream_desc[p]  = desc[p];
            stream_bank[p]  = bank[p];
            stream_index[p] = 0;
          end else if (bank[p] != stream_bank[p]) begin
            $error("bank model: port %0d stepped bank %0d with a stream open on bank %0d", p,
                   bank[p], stream_bank[p]);
            step_errors++;
          end
          if (count[p] == 0 || count[p] > SUBBLOCKS) begin
            $error("bank model: port %0d step of %0d elements", p, count[p]);
            step_errors++;
          end
          entering[bank[p]]++;
          used = '0;
          for (int i = 0; i < count[p]; i++) begin
            offsets[i] = element_offset(stream_desc[p], stream_index[p] + i);
            if (used[offsets[i]%SUBBLOCKS]) begin
              $error("bank model: port %0d step hits sub-block %0d twice", p,
                     offsets[i] % SUBBLOCKS);
              step_errors++;
            end
            used[offsets[i]%SUBBLOCKS] = 1'b1;
          end
          stream_index[p] += count[p];
          if (!bank_owned(bank[p], cycle_i + 1)) begin
            entry.refused = 1'b1;
          end else if (write[p]) begin
            for (int i = 0; i < count[p]; i++) begin
              mem[bank[p]*BANK_SAMPLES+offsets[i]] = wdata[p][i];
            end
          end else begin
            for (int i = 0; i < count[p]; i++) begin
              entry.data[i] = mem[bank[p]*BANK_SAMPLES+offsets[i]];
            end
          end
          stage1[p] <= entry;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (entering[b] > 1) begin
          $error("bank model: %0d steps enter bank %0d in one cycle", entering[b], b);
          step_errors++;
        end
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  assign port_a.refused = stage2[0].valid && stage2[0].refused;
  assign port_b.refused = stage2[1].valid && stage2[1].refused;
  assign port_s.refused = stage2[2].valid && stage2[2].refused;
  assign port_a.rvalid  = stage3[0].valid && !stage3[0].refused && !stage3[0].write;
  assign port_b.rvalid  = stage3[1].valid && !stage3[1].refused && !stage3[1].write;
  assign port_s.rvalid  = 1'b0;
  assign port_a.rcount  = stage3[0].count;
  assign port_b.rcount  = stage3[1].count;
  assign port_s.rcount  = '0;
  assign port_a.rdata   = stage3[0].data;
  assign port_b.rdata   = stage3[1].data;
  assign port_s.rdata   = '0;

  // ==========================================================================
  // Loading and checking
  // ==========================================================================
  task automatic load(input string path);
    $readmemh(path, mem);
  endtask

  task automatic reset_streams();
    for (int p = 0; p < PORTS; p++) begin
      stage1[p] = '{valid: 1'b0, refused: 1'b0, write: 1'b0, count: '0, data: '0};
      stage2[p] = stage1[p];
      stage3[p] = stage1[p];
    end
    for (int b = 0; b < NUM_BANKS; b++) revoke_cycle[b] = 32'hFFFF_FFFF;
    owned = '1;
  endtask

  function automatic int unsigned compare(input string path, input string name);
    logic        [SAMPLE_W-1:0] expected   [WORDS];
    int unsigned                mismatches;
    $readmemh(path, expected);
    mismatches = 0;
    for (int w = 0; w < WORDS; w++) begin
      if (mem[w] !== expected[w]) begin
        if (mismatches < 8) begin
          $error("%s: bank %0d offset %0d holds %08h, expected %08h", name, w / BANK_SAMPLES,
                 w % BANK_SAMPLES, mem[w], expected[w]);
        end
        mismatches++;
      end
    end
    return mismatches;
  endfunction

endmodule
