// ============================================================================
// mbp_vlsu_pair.sv  Load and store paths of both clusters
// ============================================================================

module mbp_vlsu_pair
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  vstep_t                 [1:0]                   step_i,
    input  logic                   [1:0]                   flush_i,
    input  logic                   [1:0]                   halt_i,
    input  vstore_t                [1:0]                   store_i,
    input  logic                   [1:0][2:0]              rvalid_i,
    input  logic                   [1:0][2:0][2:0]         rcount_i,
    input  logic [1:0][2:0][SUBBLOCKS-1:0][SAMPLE_W-1:0]   rdata_i,
    input  logic                   [1:0][2:0]              refused_i,
    input  logic                                           present_i,
    input  logic [$bits(code_t)*CHIPS_PER_STEP*NUM_CTX-1:0] chip_i,
    input  logic [2:0][SAMPLE_W-1:0]                       twiddle_i,
    output logic                   [1:0][2:0]              req_o,
    output logic                   [1:0][2:0]              open_o,
    output logic                   [1:0][2:0]              write_o,
    output logic [1:0][2:0][BANK_W-1:0]                    bank_o,
    output stream_desc_t           [1:0][2:0]              desc_o,
    output logic                   [1:0][2:0][2:0]         count_o,
    output logic [1:0][2:0][SUBBLOCKS-1:0][SAMPLE_W-1:0]   wdata_o,
    output logic                                           advance_o,
    output logic                   [2:0]                   code_count_o,
    output logic                   [1:0]                   lane_valid_o,
    output vstep_t                 [1:0]                   lane_step_o,
    output step_codes_t            [1:0]                   lane_codes_o,
    output logic                   [ALU_LANES-1:0]         alu_mask_o,
    output logic [ALU_LANES-1:0][SAMPLE_W-1:0]             alu_a_o,
    output logic                   [MAC_LANES-1:0]         mac_mask_o,
    output logic [MAC_LANES-1:0][SAMPLE_W-1:0]             mac_a_o,
    output logic [1:0][SUBBLOCKS-1:0][SAMPLE_W-1:0]        lane_b_o,
    output logic [1:0][BFLY_PER_STEP-1:0][SAMPLE_W-1:0]    lane_c_o,
    output logic [1:0][SUBBLOCKS-1:0][IQ_W-1:0]            lane_cross_o,
    output logic                   [1:0]                   refused_o,
    output logic [1:0][ITCM_AW-1:0]                        refused_pc_o,
    output logic                   [1:0]                   reads_left_o
);
  mbp_bank_if pa[2] (), pb[2] (), ps[2] ();
  mbp_code_if pc (), no_code ();

  // ALU cluster reads codes, the MAC cluster none
  assign pc.present      = present_i;
  assign pc.chip         = chip_i;
  assign no_code.present = 1'b0;
  assign no_code.chip    = '0;
  assign advance_o       = pc.advance;
  assign code_count_o    = pc.count;

  for (genvar c = 0; c < 2; c++) begin : g_port
    assign {pa[c].rvalid, pb[c].rvalid, ps[c].rvalid}    = rvalid_i[c];
    assign {pa[c].rcount, pb[c].rcount, ps[c].rcount}    = rcount_i[c];
    assign {pa[c].rdata, pb[c].rdata, ps[c].rdata}       = rdata_i[c];
    assign {pa[c].refused, pb[c].refused, ps[c].refused} = refused_i[c];
    assign req_o[c]   = {pa[c].req, pb[c].req, ps[c].req};
    assign open_o[c]  = {pa[c].open, pb[c].open, ps[c].open};
    assign write_o[c] = {pa[c].write, pb[c].write, ps[c].write};
    assign bank_o[c]  = {pa[c].bank, pb[c].bank, ps[c].bank};
    assign desc_o[c]  = {pa[c].desc, pb[c].desc, ps[c].desc};
    assign count_o[c] = {pa[c].count, pb[c].count, ps[c].count};
    assign wdata_o[c] = {pa[c].wdata, pb[c].wdata, ps[c].wdata};
  end

  `MBP_VLSU_UNDER_TEST #(
      .LANES       (ALU_LANES),
      .MAC_OPERANDS(1'b0)
  ) u_alu (
      .clk_i(clk_i), .rst_ni(rst_ni), .step_i(step_i[0]), .flush_i(flush_i[0]), .halt_i(halt_i[0]),
      .port_a(pa[0]), .port_b(pb[0]), .port_s(ps[0]), .code(pc), .lane_valid_o(lane_valid_o[0]),
      .lane_step_o(lane_step_o[0]), .lane_codes_o(lane_codes_o[0]), .lane_mask_o(alu_mask_o), .lane_a_o(alu_a_o),
      .lane_b_o(lane_b_o[0]), .lane_cross_o(lane_cross_o[0]), .twiddle_i(twiddle_i), .lane_c_o(lane_c_o[0]), .store_i(store_i[0]),
      .refused_o(refused_o[0]), .refused_pc_o(refused_pc_o[0]), .reads_left_o(reads_left_o[0]));

  `MBP_VLSU_UNDER_TEST #(
      .LANES       (MAC_LANES),
      .MAC_OPERANDS(1'b1),
      .HAS_BFLY4   (1'b1)
  ) u_mac (
      .clk_i(clk_i), .rst_ni(rst_ni), .step_i(step_i[1]), .flush_i(flush_i[1]), .halt_i(halt_i[1]),
      .port_a(pa[1]), .port_b(pb[1]), .port_s(ps[1]), .code(no_code), .lane_valid_o(lane_valid_o[1]),
      .lane_step_o(lane_step_o[1]), .lane_codes_o(lane_codes_o[1]), .lane_mask_o(mac_mask_o), .lane_a_o(mac_a_o),
      .lane_b_o(lane_b_o[1]), .lane_cross_o(lane_cross_o[1]), .twiddle_i(twiddle_i), .lane_c_o(lane_c_o[1]), .store_i(store_i[1]),
      .refused_o(refused_o[1]), .refused_pc_o(refused_pc_o[1]), .reads_left_o(reads_left_o[1]));
endmodule
