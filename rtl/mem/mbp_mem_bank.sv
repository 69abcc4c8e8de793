// ============================================================================
// mbp_mem_bank.sv  One sample bank of four sub-blocks
// ============================================================================

module mbp_mem_bank
  import mbp_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       req_i,
    input  logic                                       open_i,
    input  logic                                       write_i,
    input  stream_desc_t                               desc_i,
    input  logic         [          2:0]               count_i,
    input  logic         [SUBBLOCKS-1:0][SAMPLE_W-1:0] wdata_i,
    output logic                                       rvalid_o,
    output logic         [          2:0]               rcount_o,
    output logic         [SUBBLOCKS-1:0][SAMPLE_W-1:0] rdata_o
);

  localparam int unsigned LANE_W = $clog2(SUBBLOCKS);

  // ==========================================================================
  // Address generator
  // ==========================================================================
  logic [SUBBLOCKS-1:0][OFFSET_W-1:0] offset;

  mbp_mem_agen u_agen (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .step_i  (req_i),
      .open_i  (open_i),
      .desc_i  (desc_i),
      .count_i (count_i),
      .offset_o(offset)
  );

  // ==========================================================================
  // Element to sub-block routing
  // ==========================================================================
  logic [SUBBLOCKS-1:0]                element_valid;
  logic [SUBBLOCKS-1:0][SUBBLOCKS-1:0] route;
  logic [SUBBLOCKS-1:0][SUBBLOCKS-1:0] hit;
  logic [SUBBLOCKS-1:0][   SUB_AW-1:0] sub_addr;
  logic [SUBBLOCKS-1:0][ SAMPLE_W-1:0] sub_wdata;
  logic [SUBBLOCKS-1:0][ SAMPLE_W-1:0] sub_rdata;
  logic [SUBBLOCKS-1:0]                sub_ce;

  for (genvar k = 0; k < SUBBLOCKS; k++) begin : g_valid
    assign element_valid[k] = count_i > 3'(k);
  end

  // The request gates only the enables and keeps off the address path
  always_comb begin
    for (int j = 0; j < SUBBLOCKS; j++) begin
      sub_addr[j]  = '0;
      sub_wdata[j] = '0;
      for (int k = 0; k < SUBBLOCKS; k++) begin
        route[j][k]  = element_valid[k] && (offset[k][LANE_W-1:0] == LANE_W'(j));
        hit[j][k]    = req_i && route[j][k];
        sub_addr[j]  = sub_addr[j] | ({SUB_AW{route[j][k]}} & offset[k][OFFSET_W-1:LANE_W]);
        sub_wdata[j] = sub_wdata[j] | ({SAMPLE_W{route[j][k]}} & wdata_i[k]);
      end
      sub_ce[j] = |hit[j];
    end
  end

  // ==========================================================================
  // Sub-blocks
  // ==========================================================================
  for (genvar j = 0; j < SUBBLOCKS; j++) begin : g_sub
    mbp_ram_sp #(
        .DEPTH(SUB_DEPTH),
        .WIDTH(SAMPLE_W)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (sub_ce[j]),
        .we_i   (write_i),
        .addr_i (sub_addr[j]),
        .wdata_i(sub_wdata[j]),
        .rdata_o(sub_rdata[j])
    );
  end

  // ==========================================================================
  // Read return in element order
  // ==========================================================================
  logic                             rvalid_q;
  logic [          2:0]             rcount_q;
  logic [SUBBLOCKS-1:0][LANE_W-1:0] lane_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rcount_q <= '0;
    end else begin
      rvalid_q <= req_i && !write_i;
      rcount_q <= (req_i && !write_i) ? count_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !write_i) begin
      for (int k = 0; k < SUBBLOCKS; k++) begin
        lane_q[k] <= offset[k][LANE_W-1:0];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < SUBBLOCKS; k++) begin
      rdata_o[k] = (rcount_q > 3'(k)) ? sub_rdata[lane_q[k]] : '0;
    end
  end

  assign rvalid_o = rvalid_q;
  assign rcount_o = rcount_q;

endmodule
