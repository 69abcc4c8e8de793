// ============================================================================
// mbp_mem.sv  Eight-bank sample memory
// ============================================================================

module mbp_mem
  import mbp_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
          mbp_bank_if.bank_side banks [NUM_BANKS]
);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    mbp_mem_bank u_bank (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (banks[b].req),
        .open_i  (banks[b].open),
        .write_i (banks[b].write),
        .desc_i  (banks[b].desc),
        .count_i (banks[b].count),
        .wdata_i (banks[b].wdata),
        .rvalid_o(banks[b].rvalid),
        .rcount_o(banks[b].rcount),
        .rdata_o (banks[b].rdata)
    );

    // Ownership, collisions and sub-block clashes are decided in the
    // crossbar, so a bank never refuses a step it is given. The bank number
    // is implied by the link.
    assign banks[b].refused = 1'b0;
  end

endmodule
