// ============================================================================
// mbp_vlsu_s_idle.sv  Load and store path with S fields seen only under req
// ============================================================================

module mbp_vlsu_s_idle
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  vstep_t                                         step_i,
    input  logic                                           flush_i,
    input  logic                                           halt_i,
    input  vstore_t                                        store_i,
    input  logic [2:0]                                     rvalid_i,
    input  logic [2:0][2:0]                                rcount_i,
    input  logic [2:0][SUBBLOCKS-1:0][SAMPLE_W-1:0]        rdata_i,
    input  logic [2:0]                                     refused_i,
    input  logic                                           present_i,
    input  logic [$bits(code_t)*CHIPS_PER_STEP*NUM_CTX-1:0] chip_i,
    output logic [2:0]                                     req_o,
    output logic [2:0]                                     write_o,
    output logic [1:0]                                     ab_open_o,
    output logic [1:0][BANK_W-1:0]                         ab_bank_o,
    output stream_desc_t [2:0]                             desc_o,
    output logic [2:0][2:0]                                count_o,
    output logic [2:0][SUBBLOCKS-1:0][SAMPLE_W-1:0]        wdata_o,
    output logic                                           s_open_o,
    output logic [BANK_W-1:0]                              s_bank_o,
    output logic                                           advance_o,
    output logic [2:0]                                     code_count_o,
    output logic                                           lane_valid_o,
    output vstep_t                                         lane_step_o,
    output step_codes_t                                    lane_codes_o,
    output logic [ALU_LANES-1:0]                           lane_mask_o,
    output logic [ALU_LANES-1:0][SAMPLE_W-1:0]             lane_a_o,
    output logic [SUBBLOCKS-1:0][SAMPLE_W-1:0]             lane_b_o,
    output logic                                           refused_o,
    output logic [ITCM_AW-1:0]                             refused_pc_o,
    output logic                                           reads_left_o
);
  mbp_bank_if pa (), pb (), ps ();
  mbp_code_if pc ();
  assign pc.present = present_i;
  assign pc.chip = chip_i;
  assign {pa.rvalid, pb.rvalid, ps.rvalid} = rvalid_i;
  assign {pa.rcount, pb.rcount, ps.rcount} = rcount_i;
  assign {pa.rdata, pb.rdata, ps.rdata} = rdata_i;
  assign {pa.refused, pb.refused, ps.refused} = refused_i;

  `MBP_VLSU_UNDER_TEST u_vlsu (.clk_i(clk_i), .rst_ni(rst_ni), .step_i(step_i), .flush_i(flush_i), .halt_i(halt_i),
      .port_a(pa), .port_b(pb), .port_s(ps), .code(pc), .lane_valid_o(lane_valid_o), .lane_step_o(lane_step_o),
      .lane_codes_o(lane_codes_o), .lane_mask_o(lane_mask_o), .lane_a_o(lane_a_o), .lane_b_o(lane_b_o), .store_i(store_i),
      .refused_o(refused_o), .refused_pc_o(refused_pc_o), .reads_left_o(reads_left_o));

  assign req_o        = {pa.req, pb.req, ps.req};
  assign write_o      = {pa.write, pb.write, ps.write};
  assign ab_open_o    = {pa.open, pb.open};
  assign ab_bank_o    = {pa.bank, pb.bank};
  assign desc_o       = {pa.desc, pb.desc, ps.desc};
  assign count_o      = {pa.count, pb.count, ps.count};
  assign wdata_o      = {pa.wdata, pb.wdata, ps.wdata};
  assign advance_o    = pc.advance;
  assign code_count_o = pc.count;

  // The crossbar samples the S port fields only with req
  assign s_open_o = ps.req && ps.open;
  assign s_bank_o = ps.req ? ps.bank : '0;
endmodule
