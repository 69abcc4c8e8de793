// ============================================================================
// m078_vlsu.sv  MAC load paths of both builds, cross operand out
// ============================================================================

module m078_vlsu
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
(
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  vstep_t                                                             step_i,
    input  logic                                                               flush_i,
    input  logic                                                               halt_i,
    input  vstore_t                                                            store_i,
    input  logic         [2:0]                                                 rvalid_i,
    input  logic         [2:0][              2:0]                              rcount_i,
    input  logic         [2:0][    SUBBLOCKS-1:0][ SAMPLE_W-1:0]               rdata_i,
    input  logic         [2:0]                                                 refused_i,
    input  logic         [2:0][     SAMPLE_W-1:0]                              twiddle_i,
    output logic         [1:0][              2:0]                              req_o,
    output logic         [1:0][              2:0]                              open_o,
    output logic         [1:0][              2:0]                              write_o,
    output logic         [1:0][              2:0][   BANK_W-1:0]               bank_o,
    output stream_desc_t [1:0][              2:0]                              desc_o,
    output logic         [1:0][              2:0][          2:0]               count_o,
    output logic         [1:0][              2:0][SUBBLOCKS-1:0][SAMPLE_W-1:0] wdata_o,
    output logic         [1:0]                                                 advance_o,
    output logic         [1:0][              2:0]                              code_count_o,
    output logic         [1:0]                                                 lane_valid_o,
    output vstep_t       [1:0]                                                 lane_step_o,
    output step_codes_t  [1:0]                                                 lane_codes_o,
    output logic         [1:0][    MAC_LANES-1:0]                              lane_mask_o,
    output logic         [1:0][    MAC_LANES-1:0][ SAMPLE_W-1:0]               lane_a_o,
    output logic         [1:0][    SUBBLOCKS-1:0][ SAMPLE_W-1:0]               lane_b_o,
    output logic         [1:0][    SUBBLOCKS-1:0][     IQ_W-1:0]               lane_cross_o,
    output logic         [1:0][BFLY_PER_STEP-1:0][ SAMPLE_W-1:0]               lane_c_o,
    output logic         [1:0]                                                 refused_o,
    output logic         [1:0][      ITCM_AW-1:0]                              refused_pc_o,
    output logic         [1:0]                                                 reads_left_o
);

  // Build 1 has the radix-4 operand map, build 0 has none
  for (genvar b = 0; b < 2; b++) begin : g_build
    mbp_bank_if pa ();
    mbp_bank_if pb ();
    mbp_bank_if ps ();
    mbp_code_if no_code ();

    // No code feed
    assign no_code.present                      = 1'b0;
    assign no_code.chip                         = '0;
    assign advance_o[b]                         = no_code.advance;
    assign code_count_o[b]                      = no_code.count;

    // Bank side of the ports
    assign {pa.rvalid, pb.rvalid, ps.rvalid}    = rvalid_i;
    assign {pa.rcount, pb.rcount, ps.rcount}    = rcount_i;
    assign {pa.rdata, pb.rdata, ps.rdata}       = rdata_i;
    assign {pa.refused, pb.refused, ps.refused} = refused_i;

    // Port side
    assign req_o[b]                             = {pa.req, pb.req, ps.req};
    assign open_o[b]                            = {pa.open, pb.open, ps.open};
    assign write_o[b]                           = {pa.write, pb.write, ps.write};
    assign bank_o[b]                            = {pa.bank, pb.bank, ps.bank};
    assign desc_o[b]                            = {pa.desc, pb.desc, ps.desc};
    assign count_o[b]                           = {pa.count, pb.count, ps.count};
    assign wdata_o[b]                           = {pa.wdata, pb.wdata, ps.wdata};

    `MBP_VLSU_UNDER_TEST #(
        .LANES       (MAC_LANES),
        .MAC_OPERANDS(1'b1),
        .HAS_BFLY4   (b == 1)
    ) u_mac (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .step_i      (step_i),
        .flush_i     (flush_i),
        .halt_i      (halt_i),
        .port_a      (pa),
        .port_b      (pb),
        .port_s      (ps),
        .code        (no_code),
        .lane_valid_o(lane_valid_o[b]),
        .lane_step_o (lane_step_o[b]),
        .lane_codes_o(lane_codes_o[b]),
        .lane_mask_o (lane_mask_o[b]),
        .lane_a_o    (lane_a_o[b]),
        .lane_b_o    (lane_b_o[b]),
        .lane_cross_o(lane_cross_o[b]),
        .twiddle_i   (twiddle_i),
        .lane_c_o    (lane_c_o[b]),
        .store_i     (store_i),
        .refused_o   (refused_o[b]),
        .refused_pc_o(refused_pc_o[b]),
        .reads_left_o(reads_left_o[b])
    );
  end

endmodule
