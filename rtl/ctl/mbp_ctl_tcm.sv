// ============================================================================
// mbp_ctl_tcm.sv  Instruction and data TCMs with the host port
// ============================================================================

module mbp_ctl_tcm
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input logic clk_i,
    input logic hard_rst_ni,
    input logic core_in_reset_i,

    // Core instruction port
    input  logic                itcm_req_i,
    input  logic [ITCM_WAW-1:0] itcm_addr_i,
    output logic [    XLEN-1:0] itcm_rdata_o,

    // Core data port
    input  logic                dtcm_req_i,
    input  logic [         3:0] dtcm_we_i,
    input  logic [DTCM_WAW-1:0] dtcm_addr_i,
    input  logic [    XLEN-1:0] dtcm_wdata_i,
    output logic [    XLEN-1:0] dtcm_rdata_o,

    // Host port, served while the core is in reset
    input  logic            host_tcm_req_i,
    input  logic            host_tcm_we_i,
    // Byte address of a word, the strobes select the bytes
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    16:0] host_tcm_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [XLEN-1:0] host_tcm_wdata_i,
    input  logic [     3:0] host_tcm_wstrb_i,
    output logic [XLEN-1:0] host_tcm_rdata_o
);

  logic                host_itcm;
  logic                host_dtcm;
  logic                host_itcm_merge;
  logic                host_read_dtcm_q;

  logic                merge_q;
  logic [ITCM_WAW-1:0] merge_addr_q;
  logic [    XLEN-1:0] merge_wdata_q;
  logic [         3:0] merge_wstrb_q;
  logic [    XLEN-1:0] merged_word;

  logic                itcm_ce;
  logic                itcm_we;
  logic [ITCM_WAW-1:0] itcm_addr;
  logic [    XLEN-1:0] itcm_wdata;
  logic [    XLEN-1:0] itcm_rdata;

  logic [         3:0] dtcm_ce;
  logic                dtcm_we;
  logic [DTCM_WAW-1:0] dtcm_addr;
  logic [    XLEN-1:0] dtcm_wdata;
  logic [    XLEN-1:0] dtcm_rdata;

  // ==========================================================================
  // Host decode
  // ==========================================================================
  assign host_itcm = core_in_reset_i && host_tcm_req_i && !host_tcm_addr_i[16] && !merge_q;
  assign host_dtcm       = core_in_reset_i && host_tcm_req_i && host_tcm_addr_i[16] &&
      (host_tcm_addr_i[15:13] == 3'd0);
  assign host_itcm_merge = host_itcm && host_tcm_we_i && (host_tcm_wstrb_i != 4'hF);

  // A host ITCM write with a partial strobe reads the word first and writes
  // the merged word in the next cycle, because the macro has no write mask.
  always_ff @(posedge clk_i) begin
    if (!hard_rst_ni) begin
      merge_q <= 1'b0;
    end else begin
      merge_q <= host_itcm_merge;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_itcm_merge) begin
      merge_addr_q  <= host_tcm_addr_i[ITCM_WAW+1:2];
      merge_wdata_q <= host_tcm_wdata_i;
      merge_wstrb_q <= host_tcm_wstrb_i;
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_merge
    assign merged_word[8*b+:8] = merge_wstrb_q[b] ? merge_wdata_q[8*b+:8] : itcm_rdata[8*b+:8];
  end

  always_ff @(posedge clk_i) begin
    if (host_tcm_req_i && !host_tcm_we_i) begin
      host_read_dtcm_q <= host_tcm_addr_i[16];
    end
  end

  // ==========================================================================
  // ITCM, 16384 x 32
  // ==========================================================================
  always_comb begin
    if (merge_q) begin
      itcm_ce    = 1'b1;
      itcm_we    = 1'b1;
      itcm_addr  = merge_addr_q;
      itcm_wdata = merged_word;
    end else if (core_in_reset_i) begin
      itcm_ce    = host_itcm;
      itcm_we    = host_tcm_we_i && !host_itcm_merge;
      itcm_addr  = host_tcm_addr_i[ITCM_WAW+1:2];
      itcm_wdata = host_tcm_wdata_i;
    end else begin
      itcm_ce    = itcm_req_i;
      itcm_we    = 1'b0;
      itcm_addr  = itcm_addr_i;
      itcm_wdata = host_tcm_wdata_i;
    end
  end

  mbp_ram_sp #(
      .DEPTH(ITCM_WORDS),
      .WIDTH(XLEN)
  ) u_itcm (
      .clk_i  (clk_i),
      .ce_i   (itcm_ce),
      .we_i   (itcm_we),
      .addr_i (itcm_addr),
      .wdata_i(itcm_wdata),
      .rdata_o(itcm_rdata)
  );

  assign itcm_rdata_o = itcm_rdata;

  // ==========================================================================
  // DTCM, four byte lanes of 2048 x 8
  // ==========================================================================
  always_comb begin
    if (core_in_reset_i) begin
      dtcm_ce    = host_dtcm ? (host_tcm_we_i ? host_tcm_wstrb_i : 4'hF) : 4'h0;
      dtcm_we    = host_tcm_we_i;
      dtcm_addr  = host_tcm_addr_i[DTCM_WAW+1:2];
      dtcm_wdata = host_tcm_wdata_i;
    end else begin
      dtcm_ce    = dtcm_req_i ? ((dtcm_we_i != 4'h0) ? dtcm_we_i : 4'hF) : 4'h0;
      dtcm_we    = (dtcm_we_i != 4'h0);
      dtcm_addr  = dtcm_addr_i;
      dtcm_wdata = dtcm_wdata_i;
    end
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    mbp_ram_sp #(
        .DEPTH(DTCM_WORDS),
        .WIDTH(8)
    ) u_dtcm (
        .clk_i  (clk_i),
        .ce_i   (dtcm_ce[lane]),
        .we_i   (dtcm_we),
        .addr_i (dtcm_addr),
        .wdata_i(dtcm_wdata[8*lane+:8]),
        .rdata_o(dtcm_rdata[8*lane+:8])
    );
  end

  assign dtcm_rdata_o     = dtcm_rdata;
  assign host_tcm_rdata_o = host_read_dtcm_q ? dtcm_rdata : itcm_rdata;

endmodule
