// ============================================================================
// mbp_dma_mbx.sv  Mailbox page with message words and doorbells
// ============================================================================

module mbp_dma_mbx
  import mbp_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
           mbp_regbus_if.slave bus,
    output logic               irq_h2c_o,
    output logic               irq_c2h_o
);

  logic [MBX_WORDS-1:0][XLEN-1:0] h2c_q;
  logic [MBX_WORDS-1:0][XLEN-1:0] c2h_q;
  logic [  PAGE_AW-1:0]           offset;
  logic [          1:0]           word;
  logic                           is_h2c;
  logic                           is_c2h;
  logic                           is_h2c_bell;
  logic                           is_c2h_bell;
  logic                           write;
  logic [     XLEN-1:0]           rdata_d;
  logic [     XLEN-1:0]           rdata_q;

  assign offset = bus.addr[PAGE_AW-1:0];
  assign word = offset[3:2];
  assign is_h2c = (offset[PAGE_AW-1:4] == MBX_H2C_MSG0[PAGE_AW-1:4]) && (offset[1:0] == 2'b00);
  assign is_c2h = (offset[PAGE_AW-1:4] == MBX_C2H_MSG0[PAGE_AW-1:4]) && (offset[1:0] == 2'b00);
  assign is_h2c_bell = (offset == MBX_H2C_BELL);
  assign is_c2h_bell = (offset == MBX_C2H_BELL);
  assign write = bus.req && bus.we;

  assign bus.err = bus.req && !(is_h2c || is_c2h || is_h2c_bell || is_c2h_bell);

  // Message words, each written by its own side only
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      h2c_q <= '0;
      c2h_q <= '0;
    end else begin
      if (write && is_h2c && bus.host) begin
        h2c_q[word] <= bus.wdata;
      end
      if (write && is_c2h && !bus.host) begin
        c2h_q[word] <= bus.wdata;
      end
    end
  end

  // Doorbells
  // The bells reach the interrupt status without a register, so that a
  // write in cycle m shows in the status from m+1.
  assign irq_h2c_o = write && is_h2c_bell && bus.host;
  assign irq_c2h_o = write && is_c2h_bell && !bus.host;

  // Read data
  always_comb begin
    rdata_d = '0;
    if (is_h2c) begin
      rdata_d = h2c_q[word];
    end else if (is_c2h) begin
      rdata_d = c2h_q[word];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (bus.req && !bus.we) begin
      rdata_q <= rdata_d;
    end
  end

  assign bus.rdata = rdata_q;

endmodule
