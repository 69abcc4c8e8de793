// ============================================================================
// mbp_glb.sv  Global page with identification and core reset
// ============================================================================

module mbp_glb
  import mbp_pkg::*;
#(
    parameter bit HAS_DFE = 1'b1,
    parameter bit HAS_CGEN = 1'b1,
    parameter bit HAS_BUTTERFLY = 1'b1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
           mbp_regbus_if.slave bus,
    input  logic               alu_faulted_i,
    input  logic               mac_faulted_i,
    input  logic               dma_busy_i,
    output logic               core_rst_o,
    output logic               core_rst_next_o
);

  logic               core_rst_q;
  logic               core_rst_write;
  logic [PAGE_AW-1:0] offset;
  logic               known;
  logic [   XLEN-1:0] rdata_d;
  logic [   XLEN-1:0] rdata_q;

  assign offset = bus.addr[PAGE_AW-1:0];

  // Decode
  always_comb begin
    known   = 1'b1;
    rdata_d = '0;
    unique case (offset)
      GLB_ID:      rdata_d = GLB_ID_VALUE;
      GLB_BUILD:   rdata_d = XLEN'({HAS_BUTTERFLY, HAS_CGEN, HAS_DFE});
      GLB_CTRL:    rdata_d = XLEN'(core_rst_q);
      GLB_STATUS:  rdata_d = XLEN'({dma_busy_i, mac_faulted_i, alu_faulted_i, core_rst_q});
      GLB_VERSION: rdata_d = GLB_VERSION_VALUE;
      default:     known = 1'b0;
    endcase
  end

  // Only the host may move the core reset
  assign bus.err = bus.req && (!known || (bus.we && (offset == GLB_CTRL) && !bus.host));

  assign core_rst_write = bus.req && bus.we && bus.host && (offset == GLB_CTRL);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      core_rst_q <= 1'b1;
    end else if (core_rst_write) begin
      core_rst_q <= bus.wdata[GLB_CTRL_CORE_RST];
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
  assign core_rst_o = core_rst_q;

  // Core reset of the next cycle, for decisions registered a cycle ahead
  assign core_rst_next_o = !rst_ni || (core_rst_write ? bus.wdata[GLB_CTRL_CORE_RST] : core_rst_q);

endmodule
