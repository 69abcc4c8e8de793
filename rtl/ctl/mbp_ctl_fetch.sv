// ============================================================================
// mbp_ctl_fetch.sv  Fetch address, ITCM request and hardware loops
// ============================================================================

module mbp_ctl_fetch
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pipeline control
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

    // Loop CSRs, written and counted in EX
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

  logic [NUM_HWLOOPS-1:0]                write_start;
  logic [NUM_HWLOOPS-1:0]                write_end;
  logic [NUM_HWLOOPS-1:0]                write_count;

  logic [NUM_HWLOOPS-1:0]                hit;
  logic [NUM_HWLOOPS-1:0]                step;
  logic [NUM_HWLOOPS-1:0]                take;
  logic                                  advance;
  logic                                  restore;
  logic [       XLEN-1:0]                seq_pc;
  logic [       XLEN-1:0]                fetch_pc;
  logic                                  fetch;

  // ==========================================================================
  // Loop end check, loop 0 first
  // ==========================================================================
  for (genvar l = 0; l < NUM_HWLOOPS; l++) begin : g_hit
    assign hit[l] = (if_pc_q[XLEN-1:ITCM_AW] == '0) && (if_pc_q[ITCM_AW-1:2] == end_q[l]) &&
        (ahead_q[l] != '0);
  end

  assign step[0] = hit[0];
  assign take[0] = hit[0] && (ahead_q[0] != XLEN'(1));
  assign step[1] = hit[1] && !take[0];
  assign take[1] = step[1] && (ahead_q[1] != XLEN'(1));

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
  assign advance  = if_valid_q && !stall_i && !redirect_i && !flush_i;
  assign restore  = redirect_i || flush_i;
  assign fetch    = redirect_i || advance;
  assign fetch_pc = redirect_i ? redirect_pc_i : seq_pc;

  assign itcm_req_o  = fetch && (fetch_pc[XLEN-1:ITCM_AW] == '0);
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

  // A trap in MEM gives back the count its instruction took in EX
  for (genvar l = 0; l < NUM_HWLOOPS; l++) begin : g_loop
    always_comb begin
      if (write_count[l]) begin
        count_next[l] = csr_wdata_i;
      end else if (count_restore_i[l]) begin
        count_next[l] = count_q[l] + XLEN'(1);
      end else if (count_step_i[l] && count_q[l] != '0) begin
        count_next[l] = count_q[l] - XLEN'(1);
      end else begin
        count_next[l] = count_q[l];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        start_q[l] <= '0;
        end_q[l]   <= '0;
        count_q[l] <= '0;
        ahead_q[l] <= '0;
      end else begin
        if (write_start[l]) begin
          start_q[l] <= csr_wdata_i[ITCM_AW-1:2];
        end
        if (write_end[l]) begin
          end_q[l] <= csr_wdata_i[ITCM_AW-1:2];
        end
        count_q[l] <= count_next[l];
        if (restore || write_count[l]) begin
          ahead_q[l] <= count_next[l];
        end else if (advance && step[l]) begin
          ahead_q[l] <= ahead_q[l] - XLEN'(1);
        end
      end
    end
  end

  assign loop_start_o = start_q;
  assign loop_end_o   = end_q;
  assign loop_count_o = count_q;

endmodule
