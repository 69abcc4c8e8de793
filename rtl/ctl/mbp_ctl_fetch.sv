// ============================================================================
// mbp_ctl_fetch.sv  Fetch address, ITCM request and hardware loops
// ============================================================================

module mbp_ctl_fetch
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pipeline control, the trap ahead of the others
    input logic            jump_i,
    input logic [XLEN-1:0] jump_pc_i,
    input logic            trap_i,
    input logic [XLEN-1:0] trap_pc_i,
    input logic            redirect_i,
    input logic [XLEN-1:0] redirect_pc_i,
    input logic            stall_i,
    input logic            flush_i,

    // ITCM, address in the cycle before IF
    output logic                itcm_req_o,
    output logic [ITCM_WAW-1:0] itcm_addr_o,

    // IF stage
    output logic                   if_valid_o,
    output logic [       XLEN-1:0] if_pc_o,
    output logic                   if_fault_o,
    output logic [NUM_HWLOOPS-1:0] if_loop_step_o,

    // Loop CSRs, written and counted in EX unless trap_i, and given back
    // by trap_i
    input logic                   csr_we_i,
    input logic [           11:0] csr_addr_i,
    input logic [       XLEN-1:0] csr_wdata_i,
    input logic [NUM_HWLOOPS-1:0] count_step_i,
    input logic [NUM_HWLOOPS-1:0] count_restore_i,

    output logic [NUM_HWLOOPS-1:0][LOOP_PC_W-1:0] loop_start_o,
    output logic [NUM_HWLOOPS-1:0][LOOP_PC_W-1:0] loop_end_o,
    output logic [NUM_HWLOOPS-1:0][     XLEN-1:0] loop_count_o
);

  logic                                  if_valid_q;
  logic [       XLEN-1:0]                if_pc_q;
  logic                                  if_fault_q;

  logic [NUM_HWLOOPS-1:0][LOOP_PC_W-1:0] start_q;
  logic [NUM_HWLOOPS-1:0][LOOP_PC_W-1:0] end_q;
  logic [NUM_HWLOOPS-1:0][     XLEN-1:0] count_q;
  logic [NUM_HWLOOPS-1:0][     XLEN-1:0] count_next;
  logic [NUM_HWLOOPS-1:0][     XLEN-1:0] ahead_q;
  logic [NUM_HWLOOPS-1:0]                resync_q;
  logic [NUM_HWLOOPS-1:0][     XLEN-1:0] ahead;

  logic [NUM_HWLOOPS-1:0]                write_start;
  logic [NUM_HWLOOPS-1:0]                write_end;
  logic [NUM_HWLOOPS-1:0]                write_count;

  logic [NUM_HWLOOPS-1:0]                hit;
  logic [NUM_HWLOOPS-1:0]                step;
  logic [NUM_HWLOOPS-1:0]                take;
  logic                                  advance;
  logic                                  restore;
  logic                                  redirect;
  logic [       XLEN-1:0]                seq_pc;
  logic [       XLEN-1:0]                fetch_pc;
  logic [       XLEN-1:0]                fetch_pc_jump;
  logic [       XLEN-1:0]                fetch_pc_early;
  logic                                  fetch;
  logic                                  fetch_early;
  logic                                  req_jump;

  // ==========================================================================
  // Loop end check, loop 0 first
  // ==========================================================================
  // After a redirect, a flush or a count write, the fetch-side count is
  // taken from count_q in the next cycle and not from count_next, because
  // count_next has the count update behind the flush decision.
  for (genvar l = 0; l < NUM_HWLOOPS; l++) begin : g_hit
    assign ahead[l] = resync_q[l] ? count_q[l] : ahead_q[l];
    assign hit[l] = (if_pc_q[XLEN-1:ITCM_AW] == '0) && (if_pc_q[ITCM_AW-1:2] == end_q[l]) &&
        (ahead[l] != '0);
  end

  assign step[0] = hit[0];
  assign take[0] = hit[0] && (ahead[0] != XLEN'(1));
  assign step[1] = hit[1] && !take[0];
  assign take[1] = step[1] && (ahead[1] != XLEN'(1));

  always_comb begin
    if (take[0]) begin
      seq_pc = {{(XLEN - ITCM_AW) {1'b0}}, start_q[0], 2'b00};
    end else if (take[1]) begin
      seq_pc = {{(XLEN - ITCM_AW) {1'b0}}, start_q[1], 2'b00};
    end else begin
      seq_pc = if_pc_q + XLEN'(4);
    end
  end

  // ==========================================================================
  // Fetch request
  // ==========================================================================
  // The trap in MEM comes last, behind the register bus error, and picks
  // the address at the last level. Stall, jump and flush are given without
  // the trap, so they are don't-cares in a trap cycle.
  assign redirect = jump_i || redirect_i;
  assign advance = if_valid_q && !stall_i && !redirect && !flush_i && !trap_i;
  assign restore = trap_i || redirect || flush_i;
  assign fetch_early = redirect_i || advance;
  assign fetch_pc_early = redirect_i ? redirect_pc_i : seq_pc;
  assign fetch = jump_i || trap_i || fetch_early;
  assign fetch_pc_jump = jump_i ? jump_pc_i : fetch_pc_early;
  assign fetch_pc = trap_i ? trap_pc_i : fetch_pc_jump;

  assign req_jump = jump_i ? (jump_pc_i[XLEN-1:ITCM_AW] == '0) :
      (fetch_early && fetch_pc_early[XLEN-1:ITCM_AW] == '0);
  assign itcm_req_o = trap_i ? (trap_pc_i[XLEN-1:ITCM_AW] == '0) : req_jump;
  assign itcm_addr_o = fetch_pc[ITCM_AW-1:2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      if_valid_q <= 1'b0;
      if_pc_q    <= '0;
      if_fault_q <= 1'b0;
    end else if (fetch) begin
      if_valid_q <= 1'b1;
      if_pc_q    <= fetch_pc;
      if_fault_q <= (fetch_pc[XLEN-1:ITCM_AW] != '0);
    end else if (flush_i) begin
      if_valid_q <= 1'b0;
    end
  end

  assign if_valid_o     = if_valid_q;
  assign if_pc_o        = if_pc_q;
  assign if_fault_o     = if_fault_q;
  assign if_loop_step_o = step;

  // ==========================================================================
  // Loop registers
  // ==========================================================================
  assign write_start[0] = csr_we_i && (csr_addr_i == CSR_LP0_START);
  assign write_end[0]   = csr_we_i && (csr_addr_i == CSR_LP0_END);
  assign write_count[0] = csr_we_i && (csr_addr_i == CSR_LP0_COUNT);
  assign write_start[1] = csr_we_i && (csr_addr_i == CSR_LP1_START);
  assign write_end[1]   = csr_we_i && (csr_addr_i == CSR_LP1_END);
  assign write_count[1] = csr_we_i && (csr_addr_i == CSR_LP1_COUNT);

  // A trap in MEM gives back the count its instruction took in EX, and
  // cancels the write and step of the instruction in EX. Both sums are built
  // from count_q alone, and the trap picks the count at the last level,
  // because it comes behind the register bus error.
  for (genvar l = 0; l < NUM_HWLOOPS; l++) begin : g_loop
    logic [XLEN-1:0] count_up;
    logic [XLEN-1:0] count_down;
    logic [XLEN-1:0] count_run;
    logic [XLEN-1:0] count_trap;
    logic            pick_write;
    logic            pick_down;
    logic            pick_hold;

    assign count_up = count_q[l] + XLEN'(1);
    assign count_down = count_q[l] - XLEN'(1);

    assign pick_write = write_count[l];
    assign pick_down = !write_count[l] && count_step_i[l] && count_q[l] != '0;
    assign pick_hold = !(pick_write || pick_down);

    assign count_run = ({XLEN{pick_write}} & csr_wdata_i) | ({XLEN{pick_down}} & count_down) |
        ({XLEN{pick_hold}} & count_q[l]);
    assign count_trap = count_restore_i[l] ? count_up : count_q[l];
    assign count_next[l] = trap_i ? count_trap : count_run;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        start_q[l] <= '0;
        end_q[l] <= '0;
        count_q[l] <= '0;
        ahead_q[l] <= '0;
        resync_q[l] <= 1'b0;
      end else begin
        if (write_start[l] && !trap_i) begin
          start_q[l] <= csr_wdata_i[ITCM_AW-1:2];
        end
        if (write_end[l] && !trap_i) begin
          end_q[l] <= csr_wdata_i[ITCM_AW-1:2];
        end
        count_q[l]  <= count_next[l];
        resync_q[l] <= restore || write_count[l];
        if (!(restore || write_count[l])) begin
          ahead_q[l] <= (advance && step[l]) ? ahead[l] - XLEN'(1) : ahead[l];
        end
      end
    end
  end

  assign loop_start_o = start_q;
  assign loop_end_o   = end_q;
  assign loop_count_o = count_q;

endmodule
