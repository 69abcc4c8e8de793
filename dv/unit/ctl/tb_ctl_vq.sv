// ============================================================================
// tb_ctl_vq.sv  Vector queue model for the controller testbench
// ============================================================================

module tb_ctl_vq
  import mbp_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input longint       cycle_i,
          mbp_vq_if.seq vq,

    // Behaviour, set by the program through the testbench page
    input logic [31:0] start_every_i,
    input logic        fault_set_i,
    input logic        fault_clear_i,

    // Scenario mode: each entry starts a fixed time after the previous one
    input logic                     scenario_i,
    input logic        [31:0]       op_cycles_i,
    input logic        [31:0]       cfg_cycles_i,
    input logic        [31:0]       elements_per_cycle_i,
    input logic                     scenario_faulted_i,
    input int unsigned              fault_windows_i,
    input logic        [ 7:0][31:0] fault_cycles_i,

    // Record
    output logic        [31:0] push_count_o,
    output logic        [31:0] last_push_cycle_o,
    output vinstr_t            last_instr_o,
    output logic        [31:0] last_start_cycle_o,
    output logic        [ 2:0] level_o,
    output int unsigned        bad_push_count_o
);

  logic [ 2:0] level_q;
  logic [31:0] age_q;
  logic        full_q;
  logic        faulted_q;
  logic        started;
  logic        dropped_q;
  logic        started_q;
  logic        drop;
  logic [ 2:0] level_next;

  // Scenario entries: push cycle, start cycle and the cycle a fault drops it
  localparam int unsigned ENTRIES = 64;
  longint      entry_pushed   [ENTRIES];
  longint      entry_start    [ENTRIES];
  longint      entry_dropped  [ENTRIES];
  int unsigned entry_count;
  longint      last_start;
  longint      last_busy;
  int unsigned scenario_level;

  assign started = (level_q != 3'd0) && (start_every_i != 0) && (age_q >= start_every_i - 1) && !faulted_q;

  always_comb begin
    level_next = level_q + 3'(vq.push) - 3'(started);
    if (fault_set_i || faulted_q) begin
      level_next = 3'd0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_q            <= '0;
      age_q              <= '0;
      full_q             <= 1'b0;
      faulted_q          <= 1'b0;
      push_count_o       <= '0;
      last_push_cycle_o  <= '0;
      last_instr_o       <= '0;
      last_start_cycle_o <= '0;
      bad_push_count_o   <= 0;
      dropped_q          <= 1'b0;
      started_q          <= 1'b0;
    end else begin
      level_q <= level_next;
      full_q  <= (level_next == 3'(VQ_DEPTH));

      if (fault_clear_i) begin
        faulted_q <= 1'b0;
      end else if (fault_set_i) begin
        faulted_q <= 1'b1;
      end

      // The head starts start_every cycles after its arrival or the last start
      if (started || (level_q == 3'd0 && vq.push)) begin
        age_q <= '0;
      end else if (level_q != 3'd0) begin
        age_q <= age_q + 1;
      end

      if (started) begin
        last_start_cycle_o <= 32'(cycle_i);
      end

      // A push in the cycle the cluster faults is not taken
      dropped_q <= vq.push && drop;
      started_q <= started;

      if (vq.push && !drop) begin
        push_count_o      <= push_count_o + 1;
        last_push_cycle_o <= 32'(cycle_i);
        last_instr_o      <= vq.instr;
        if (full_q || faulted_q || level_q == 3'(VQ_DEPTH)) begin
          bad_push_count_o <= bad_push_count_o + 1;
          $error("tb_ctl_vq: push in cycle %0d while full or faulted", cycle_i);
        end
      end
    end
  end

  always_comb begin
    drop = !scenario_i && fault_set_i;
    for (int w = 0; w < 8; w++) begin
      if (scenario_i && w < fault_windows_i && longint'(fault_cycles_i[w]) == cycle_i + 1) begin
        drop = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Scenario mode, the reference model's queue timing
  // ==========================================================================
  always_comb begin
    scenario_level = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (i < entry_count && entry_pushed[i] < cycle_i && cycle_i <= entry_start[i] &&
          (entry_dropped[i] < 0 || cycle_i < entry_dropped[i])) begin
        scenario_level++;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_count <= 0;
      last_start  <= -1;
      last_busy   <= 0;
    end else if (scenario_i && vq.push) begin
      longint start;
      longint dropped;
      longint busy;
      start = cycle_i + 1;
      if (last_start >= 0 && last_start + last_busy > start) begin
        start = last_start + last_busy;
      end
      dropped = -1;
      for (int w = 0; w < 8; w++) begin
        if (dropped < 0 && w < fault_windows_i && cycle_i < longint'(fault_cycles_i[w]) &&
            longint'(fault_cycles_i[w]) <= start) begin
          dropped = longint'(fault_cycles_i[w]);
        end
      end
      if (vq.instr.vclass == VCLASS_CFG) begin
        busy = longint'(cfg_cycles_i);
      end else if (elements_per_cycle_i == 0) begin
        busy = longint'(op_cycles_i);
      end else begin
        busy = longint'(op_cycles_i) + (longint'(vq.instr.data) + longint'(elements_per_cycle_i) - 1) /
            longint'(elements_per_cycle_i);
      end
      if (entry_count < ENTRIES) begin
        entry_pushed[entry_count]  <= cycle_i;
        entry_start[entry_count]   <= start;
        entry_dropped[entry_count] <= dropped;
        entry_count                <= entry_count + 1;
      end else begin
        $error("tb_ctl_vq: more than %0d scenario entries", ENTRIES);
      end
      if (dropped < 0) begin
        last_start <= start;
        last_busy  <= busy;
      end
    end
  end

  assign vq.full    = scenario_i ? (scenario_level >= VQ_DEPTH) : full_q;
  assign vq.faulted = scenario_i ? scenario_faulted_i : faulted_q;
  assign vq.started = started_q;
  assign vq.dropped = dropped_q;
  assign level_o    = level_q;

endmodule
