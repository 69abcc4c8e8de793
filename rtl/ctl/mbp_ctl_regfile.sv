// ============================================================================
// mbp_ctl_regfile.sv  Integer register file, two reads and one write
// ============================================================================

module mbp_ctl_regfile
  import mbp_pkg::*;
(
    input logic clk_i,

    input  logic [     4:0] raddr_a_i,
    output logic [XLEN-1:0] rdata_a_o,
    input  logic [     4:0] raddr_b_i,
    output logic [XLEN-1:0] rdata_b_o,

    input logic            we_i,
    input logic [     4:0] waddr_i,
    input logic [XLEN-1:0] wdata_i
);

  logic [31:0][XLEN-1:0] regs_q;

  // x0 is a constant, so every read index names an entry
  assign regs_q[0] = '0;

  for (genvar r = 1; r < 32; r++) begin : g_reg
    always_ff @(posedge clk_i) begin
      if (we_i && waddr_i == 5'(r)) begin
        regs_q[r] <= wdata_i;
      end
    end
  end

  // A write in the same cycle passes through, so decode sees writeback
  always_comb begin
    if (we_i && waddr_i != 5'd0 && waddr_i == raddr_a_i) begin
      rdata_a_o = wdata_i;
    end else begin
      rdata_a_o = regs_q[raddr_a_i];
    end
  end

  always_comb begin
    if (we_i && waddr_i != 5'd0 && waddr_i == raddr_b_i) begin
      rdata_b_o = wdata_i;
    end else begin
      rdata_b_o = regs_q[raddr_b_i];
    end
  end

endmodule
