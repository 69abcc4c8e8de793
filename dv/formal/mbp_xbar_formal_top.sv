// ============================================================================
// mbp_xbar_formal_top.sv  Crossbar proof harness with bank models
// ============================================================================

module mbp_xbar_formal_top
  import mbp_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_next_i,

    // Register bus
    input logic              reg_req_i,
    input logic              reg_we_i,
    input logic              reg_host_i,
    input logic [REG_AW-1:0] reg_addr_i,
    input logic [  XLEN-1:0] reg_wdata_i,

    // Port steps
    input logic         [NUM_PORTS-1:0]             port_req_i,
    input logic         [NUM_PORTS-1:0]             port_open_i,
    input logic         [NUM_PORTS-1:0]             port_write_i,
    input logic         [NUM_PORTS-1:0][BANK_W-1:0] port_bank_i,
    input stream_desc_t [NUM_PORTS-1:0]             port_desc_i,
    input logic         [NUM_PORTS-1:0][       2:0] port_count_i,
    input logic         [NUM_PORTS-1:0][ TAG_W-1:0] port_tag_i
);

  mbp_regbus_if regbus ();
  mbp_own_if own ();
  mbp_bank_if ports[NUM_PORTS] ();
  mbp_bank_if banks[NUM_BANKS] ();

  assign regbus.req   = reg_req_i;
  assign regbus.we    = reg_we_i;
  assign regbus.host  = reg_host_i;
  assign regbus.addr  = reg_addr_i;
  assign regbus.wdata = reg_wdata_i;

  // ==========================================================================
  // Port side
  // ==========================================================================

  // A read step carries its tag in the low bits of write data element 0
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign ports[i].req   = port_req_i[i];
    assign ports[i].open  = port_open_i[i];
    assign ports[i].write = port_write_i[i];
    assign ports[i].bank  = port_bank_i[i];
    assign ports[i].desc  = port_desc_i[i];
    assign ports[i].count = port_count_i[i];
    assign ports[i].wdata = {{(SUBBLOCKS * SAMPLE_W - TAG_W) {1'b0}}, port_tag_i[i]};
  end

  // ==========================================================================
  // Bank models
  // ==========================================================================

  // Each bank returns a read two cycles after the step was presented, with
  // the step's tag in place of the samples
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic             rvalid_q;
    logic [      2:0] rcount_q;
    logic [TAG_W-1:0] rtag_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rvalid_q <= 1'b0;
        rcount_q <= '0;
        rtag_q   <= '0;
      end else begin
        rvalid_q <= banks[b].req && !banks[b].write;
        rcount_q <= banks[b].count;
        rtag_q   <= banks[b].wdata[0][TAG_W-1:0];
      end
    end

    assign banks[b].rvalid  = rvalid_q;
    assign banks[b].rcount  = rcount_q;
    assign banks[b].rdata   = {{(SUBBLOCKS * SAMPLE_W - TAG_W) {1'b0}}, rtag_q};
    assign banks[b].refused = 1'b0;
  end

  // ==========================================================================
  // Core reset as the global page holds it
  // ==========================================================================
  logic core_rst_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      core_rst_q <= 1'b1;
    end else begin
      core_rst_q <= core_rst_next_i;
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  mbp_xbar u_xbar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_rst_i     (core_rst_q),
      .core_rst_next_i(core_rst_next_i),
      .regbus         (regbus),
      .own            (own),
      .ports          (ports),
      .banks          (banks)
  );

endmodule
