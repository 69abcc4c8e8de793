// ============================================================================
// mbp_vseq_decode_pair.sv  Head decode of both clusters side by side
// ============================================================================

module vseq_decode_pair
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
(
    input  vcfg_t   cfg_i,
    input  vinstr_t stay_head_i,
    input  vinstr_t next_head_i,
    output vinfo_t  alu_stay_info_o,
    output vinfo_t  alu_next_info_o,
    output vinfo_t  mac_stay_info_o,
    output vinfo_t  mac_next_info_o
);

  `MBP_VSEQ_DECODE_UNDER_TEST #(
      .IS_MAC   (1'b0),
      .STORE_LAT(ALU_STORE_LAT),
      .DUMP_LAT (ALU_DUMP_LAT)
  ) u_alu (
      .cfg_i      (cfg_i),
      .stay_head_i(stay_head_i),
      .next_head_i(next_head_i),
      .stay_info_o(alu_stay_info_o),
      .next_info_o(alu_next_info_o)
  );

  `MBP_VSEQ_DECODE_UNDER_TEST #(
      .IS_MAC   (1'b1),
      .STORE_LAT(MAC_STORE_LAT),
      .DUMP_LAT (MAC_DUMP_LAT)
  ) u_mac (
      .cfg_i      (cfg_i),
      .stay_head_i(stay_head_i),
      .next_head_i(next_head_i),
      .stay_info_o(mac_stay_info_o),
      .next_info_o(mac_next_info_o)
  );

endmodule
