// ============================================================================
// mbp_vlsu.sv  Cluster load and store paths on ports A, B, S
// ============================================================================

module mbp_vlsu
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
#(
    parameter int unsigned LANES         = ALU_LANES,
    parameter bit          MAC_OPERANDS  = 1'b0,
    // Radix-4 operand map, and W(k), W(2k) and W(3k) of its butterfly
    parameter bit          HAS_BFLY4     = MAC_OPERANDS,
    parameter int unsigned TWIDDLE_READS = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Steps from the sequencer
    input vstep_t step_i,
    input logic   flush_i,
    input logic   halt_i,

    mbp_bank_if.port port_a,
    mbp_bank_if.port port_b,
    mbp_bank_if.port port_s,
    mbp_code_if.user code,

    // Lane feed toward the datapath, one cycle after the read data
    output logic                                      lane_valid_o,
    output vstep_t                                    lane_step_o,
    output step_codes_t                               lane_codes_o,
    output logic        [    LANES-1:0]               lane_mask_o,
    output logic        [    LANES-1:0][SAMPLE_W-1:0] lane_a_o,
    output logic        [SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b_o,
    // I part of the first operand of the cross product x.I y.Q, the
    // demapper's amplitude in DEMAP (MAC operand map only)
    output logic        [SUBBLOCKS-1:0][    IQ_W-1:0] lane_cross_o,

    // Butterfly twiddles in, their A operands out (MAC operand map only)
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [TWIDDLE_READS-1:0][SAMPLE_W-1:0] twiddle_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [BFLY_PER_STEP-1:0][SAMPLE_W-1:0] lane_c_o,

    // Results from the datapath, presented at S in the next cycle
    input vstore_t store_i,

    output logic               refused_o,
    output logic [ITCM_AW-1:0] refused_pc_o,
    output logic               reads_left_o
);

  localparam int unsigned HALF = SUBBLOCKS;

  // ==========================================================================
  // Read ports
  // ==========================================================================
  vstep_t step_p_q;
  logic   take_step;
  logic   take_b;

  assign take_step = step_i.valid && !flush_i;
  assign take_b    = take_step && step_i.use_b;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_a.req   <= 1'b0;
      port_a.open  <= 1'b0;
      port_a.bank  <= '0;
      port_a.desc  <= '0;
      port_a.count <= '0;
      port_b.req   <= 1'b0;
      port_b.open  <= 1'b0;
      port_b.bank  <= '0;
      port_b.desc  <= '0;
      port_b.count <= '0;
    end else begin
      port_a.req <= take_step;
      port_b.req <= take_b;
      if (take_step) begin
        port_a.open  <= step_i.first;
        port_a.bank  <= step_i.bank_a;
        port_a.count <= step_i.count;
        if (step_i.first) port_a.desc <= step_i.desc_a;
      end
      if (take_b) begin
        port_b.open  <= step_i.first;
        port_b.bank  <= step_i.bank_b;
        port_b.count <= step_i.count;
        if (step_i.first) port_b.desc <= step_i.desc_b;
      end
    end
  end

  assign port_a.write = 1'b0;
  assign port_a.wdata = '0;
  assign port_b.write = 1'b0;
  assign port_b.wdata = '0;

  // ==========================================================================
  // Codes, taken in the cycle a step is presented
  // ==========================================================================
  step_codes_t step_codes;

  always_comb begin
    for (int unsigned pos = 0; pos < CHIPS_PER_STEP; pos++) begin
      for (int unsigned j = 0; j < ALU_ACCS; j++) begin
        code_t                   own;
        code_t                   chip;
        logic        [CTX_W-1:0] context_index;
        int unsigned             chip_index;
        own           = step_p_q.code_instr[CODE_W*j+:CODE_W];
        chip_index    = (step_p_q.mode == LOAD_BCAST) ? 0 : pos;
        context_index = (step_p_q.csrc == CSRC_CTX) ? CTX_W'(j) : step_p_q.ctx_base + CTX_W'(j);
        chip          = code.chip[context_index][chip_index];
        case (step_p_q.csrc)
          CSRC_INSTR: step_codes[pos][j] = own;
          CSRC_CTX, CSRC_CTXB: step_codes[pos][j] = chip;
          default: begin
            step_codes[pos][j].zero = own.zero || chip.zero;
            step_codes[pos][j].rot  = own.rot + (step_p_q.conj ? -chip.rot : chip.rot);
          end
        endcase
      end
    end
  end

  assign code.advance = code.present && port_a.req && (step_p_q.csrc != CSRC_INSTR);
  assign code.count   = port_a.count;

  // ==========================================================================
  // Step pipeline to the read data
  // ==========================================================================
  vstep_t      step_1_q;
  vstep_t      step_2_q;
  vstep_t      step_3_q;
  step_codes_t codes_1_q;
  step_codes_t codes_2_q;
  step_codes_t codes_3_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_p_q <= '0;
      step_1_q <= '0;
      step_2_q <= '0;
      step_3_q <= '0;
    end else begin
      step_p_q.valid <= take_step;
      step_1_q.valid <= step_p_q.valid && !flush_i;
      step_2_q.valid <= step_1_q.valid && !flush_i;
      step_3_q.valid <= step_2_q.valid && !flush_i;
      if (take_step) step_p_q <= step_i;
      if (step_p_q.valid) step_1_q <= step_p_q;
      if (step_1_q.valid) step_2_q <= step_1_q;
      if (step_2_q.valid) step_3_q <= step_2_q;
      if (flush_i) begin
        step_p_q.valid <= 1'b0;
        step_1_q.valid <= 1'b0;
        step_2_q.valid <= 1'b0;
        step_3_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_p_q.valid) codes_1_q <= step_codes;
    if (step_1_q.valid) codes_2_q <= codes_1_q;
    if (step_2_q.valid) codes_3_q <= codes_2_q;
  end

  // ==========================================================================
  // Lane input registers
  // ==========================================================================

  // Lanes load only for the elements of a step, so idle lanes keep their value.
  // With the MAC operand map the lanes hold the multiplier operands: A and B,
  // A twice for MAG2 and SEARCH, B with its twiddle for butterfly b in lanes
  // 2b and 2b+1, and x1, x2 and x3 of a radix-4 butterfly with their twiddles
  // in lanes 1 to 3. A DEMAP lane holds symbol x, its weight w' in both
  // parts of the second operand and the amplitude in the cross operand.
  logic                              capture;
  logic                              mac_square;
  logic                              mac_bfly;
  logic                              mac_demap;
  logic                              quad_capture;
  logic                              quad_first;
  logic                              quad_second_q;
  logic                              lane_load;
  // Radix-4 holding registers, unused in the ALU cluster
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  HALF/2-1:0][SAMPLE_W-1:0] hold_x0_q;
  logic [  HALF/2-1:0][SAMPLE_W-1:0] hold_x2_q;
  logic [SAMPLE_W-1:0]               hold_x1_q;
  logic [SAMPLE_W-1:0]               hold_x3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   LANES-1:0]               load_a;
  logic [    HALF-1:0]               load_b;
  logic [   LANES-1:0]               mask_next;
  logic [   LANES-1:0][SAMPLE_W-1:0] next_a;
  logic [    HALF-1:0][SAMPLE_W-1:0] next_b;
  logic [    HALF-1:0][    IQ_W-1:0] weight;

  // Data arriving in the fault cycle is still taken
  assign capture = step_3_q.valid;
  assign mac_square = MAC_OPERANDS &&
                      ((step_3_q.op == 7'(MAC_MAG2)) || (step_3_q.op == 7'(MAC_SEARCH)));
  assign mac_bfly = MAC_OPERANDS && (step_3_q.op == 7'(MAC_BFLY));
  assign mac_demap = MAC_OPERANDS && (step_3_q.op == 7'(MAC_DEMAP));

  // A negative weight counts as zero
  always_comb begin
    for (int unsigned i = 0; i < HALF; i++) begin
      logic [IQ_W-1:0] given;
      given     = step_3_q.use_b ? port_b.rdata[i][SAMPLE_W-1:IQ_W] : step_3_q.demap_weight;
      weight[i] = given[IQ_W-1] ? '0 : given;
    end
  end

  // A radix-4 pair's first step brings x0 and x2 of butterflies n and n+1,
  // its second step x1 and x3. Butterfly n is loaded with the second step and
  // n+1 in the next cycle, so x0 and x2 are held for two cycles and x1 and x3
  // of n+1 for one. The second butterfly of the last pair loads after the
  // operation's last step.
  assign quad_capture = MAC_OPERANDS && HAS_BFLY4 && capture && (step_3_q.op == 7'(MAC_BFLY4));
  assign quad_first = quad_capture && step_3_q.index[0];
  assign lane_load = capture || quad_second_q;

  always_comb begin
    load_a    = '0;
    load_b    = '0;
    mask_next = '0;
    next_a    = lane_a_o;
    next_b    = lane_b_o;
    case (step_3_q.mode)
      LOAD_BCAST: begin
        load_a    = '1;
        mask_next = '1;
        for (int unsigned k = 0; k + 1 < LANES; k++) begin
          next_a[k] = step_3_q.first ? '0 : lane_a_o[k+1];
        end
        next_a[LANES-1] = port_a.rdata[0];
      end
      LOAD_TWO: begin
        for (int unsigned i = 0; i < HALF; i++) begin
          if (i < 32'(step_3_q.count)) begin
            load_a[i]         = 1'b1;
            load_a[i+HALF]    = 1'b1;
            mask_next[i]      = 1'b1;
            mask_next[i+HALF] = 1'b1;
          end
          next_a[i]      = port_a.rdata[i];
          next_a[i+HALF] = port_b.rdata[i];
        end
      end
      default: begin
        for (int unsigned i = 0; i < HALF; i++) begin
          if (i < 32'(step_3_q.count)) begin
            load_a[i]    = 1'b1;
            load_b[i]    = step_3_q.use_b || mac_square || mac_demap;
            mask_next[i] = 1'b1;
          end
          next_a[i] = port_a.rdata[i];
          next_b[i] = mac_square ? port_a.rdata[i] : port_b.rdata[i];
          if (mac_demap) next_b[i] = {weight[i], weight[i]};
        end
        if (mac_bfly) begin
          for (int unsigned l = 0; l < HALF; l++) begin
            load_a[l]    = (l / 2 < 32'(step_3_q.count));
            load_b[l]    = (l / 2 < 32'(step_3_q.count));
            mask_next[l] = (l / 2 < 32'(step_3_q.count));
            next_a[l]    = port_b.rdata[l/2];
            next_b[l]    = twiddle_i[l/2];
          end
        end
      end
    endcase

    // Lane 0 multiplies nothing, it carries x0 in the butterfly operand
    if (MAC_OPERANDS && (quad_capture || quad_second_q)) begin
      load_a    = '0;
      load_b    = '0;
      mask_next = '1;
      if (quad_second_q || quad_first) begin
        for (int unsigned l = 1; l < HALF; l++) begin
          load_a[l] = 1'b1;
          load_b[l] = 1'b1;
          next_b[l] = twiddle_i[l-1];
        end
      end
      if (quad_second_q) begin
        next_a[1] = hold_x1_q;
        next_a[2] = hold_x2_q[1];
        next_a[3] = hold_x3_q;
      end else begin
        next_a[1] = port_a.rdata[0];
        next_a[2] = hold_x2_q[0];
        next_a[3] = port_b.rdata[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (lane_load && load_a[l]) lane_a_o[l] <= next_a[l];
    end
    for (int unsigned i = 0; i < HALF; i++) begin
      if (lane_load && load_b[i]) lane_b_o[i] <= next_b[i];
    end
  end

  // The cross operand loads with the lane's first operand, so that the
  // multiplier takes it straight from a register
  if (MAC_OPERANDS) begin : g_cross
    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < HALF; i++) begin
        if (lane_load && load_a[i]) begin
          lane_cross_o[i] <= mac_demap ? IQ_W'(step_3_q.demap_amp) : next_a[i][SAMPLE_W-1:IQ_W];
        end
      end
    end
  end else begin : g_no_cross
    assign lane_cross_o = '0;
  end

  if (MAC_OPERANDS) begin : g_bfly_a
    vstep_t quad_step_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        quad_second_q <= 1'b0;
      end else begin
        quad_second_q <= quad_first;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned b = 0; b < BFLY_PER_STEP; b++) begin
        if (capture && mac_bfly && (b < 32'(step_3_q.count))) lane_c_o[b] <= port_a.rdata[b];
      end
      if (quad_second_q) begin
        lane_c_o[0] <= hold_x0_q[1];
      end else if (quad_first) begin
        lane_c_o[0] <= hold_x0_q[0];
      end

      if (quad_capture && !step_3_q.index[0]) begin
        hold_x0_q <= port_a.rdata[HALF/2-1:0];
        hold_x2_q <= port_b.rdata[HALF/2-1:0];
      end
      if (quad_first) begin
        hold_x1_q   <= port_a.rdata[1];
        hold_x3_q   <= port_b.rdata[1];
        quad_step_q <= step_3_q;
      end
    end

    // Butterfly n opens the S stream when it is the operation's first. The
    // second butterfly of a pair takes the record of the pair's second step.
    always_ff @(posedge clk_i) begin
      if (quad_second_q) begin
        lane_step_o       <= quad_step_q;
        lane_step_o.first <= 1'b0;
      end else if (quad_first) begin
        lane_step_o       <= step_3_q;
        lane_step_o.first <= (step_3_q.index[VLEN_W-1:1] == '0);
        lane_step_o.last  <= 1'b0;
      end else if (capture) begin
        lane_step_o <= step_3_q;
      end
    end
  end else begin : g_no_bfly_a
    assign lane_c_o      = '0;
    assign quad_second_q = 1'b0;
    assign hold_x0_q     = '0;
    assign hold_x2_q     = '0;
    assign hold_x1_q     = '0;
    assign hold_x3_q     = '0;

    always_ff @(posedge clk_i) begin
      if (capture) lane_step_o <= step_3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lane_valid_o <= 1'b0;
      lane_mask_o  <= '0;
    end else begin
      lane_valid_o <= (capture && !quad_capture) || quad_first || quad_second_q;
      if (lane_load) lane_mask_o <= mask_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) lane_codes_o <= codes_3_q;
  end

  // ==========================================================================
  // Store port
  // ==========================================================================
  logic               take_store;
  logic [ITCM_AW-1:0] store_pc_q;
  logic [ITCM_AW-1:0] store_pc_1_q;
  logic [ITCM_AW-1:0] store_pc_2_q;
  logic [ITCM_AW-1:0] read_pc_2;

  assign take_store = store_i.valid && !halt_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_s.req   <= 1'b0;
      port_s.open  <= 1'b0;
      port_s.bank  <= '0;
      port_s.desc  <= '0;
      port_s.count <= '0;
      port_s.wdata <= '0;
      store_pc_q   <= '0;
    end else begin
      port_s.req <= take_store;
      if (take_store) begin
        port_s.open  <= store_i.open;
        port_s.bank  <= store_i.bank;
        port_s.count <= store_i.count;
        port_s.wdata <= store_i.data;
        store_pc_q   <= store_i.pc;
        if (store_i.open) port_s.desc <= store_i.desc;
      end
    end
  end

  assign port_s.write = 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      store_pc_1_q <= '0;
      store_pc_2_q <= '0;
    end else begin
      store_pc_1_q <= store_pc_q;
      store_pc_2_q <= store_pc_1_q;
    end
  end

  // ==========================================================================
  // Refused steps
  // ==========================================================================

  // A store is older than a read refused in the same cycle, so its PC wins
  assign read_pc_2    = step_2_q.pc;
  assign refused_o    = port_s.refused || port_a.refused || port_b.refused;
  assign refused_pc_o = port_s.refused ? store_pc_2_q : read_pc_2;

  // ==========================================================================
  // Reads still to return
  // ==========================================================================

  // Every read is answered BANK_READ_LATENCY cycles after it is presented, so
  // a short presentation history counts the reads still owed to the ports,
  // also those dropped after a fault
  localparam int unsigned HISTORY = BANK_READ_LATENCY - 1;

  logic [HISTORY-1:0] read_history_q;
  logic               read_presented;

  assign read_presented = port_a.req || port_b.req;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_history_q <= '0;
    end else begin
      read_history_q <= HISTORY'({read_history_q, read_presented});
    end
  end

  assign reads_left_o = read_presented || (read_history_q != '0);

endmodule
