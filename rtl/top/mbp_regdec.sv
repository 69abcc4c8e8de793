// ============================================================================
// mbp_regdec.sv  Register bus decoder with controller and host masters
// ============================================================================

// The controller always wins the bus. A host request is granted only in a
// cycle in which the controller makes none, so host traffic never moves a
// controller access.
module mbp_regdec
  import mbp_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 9
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         core_in_reset_i,
    input  logic               [NUM_PAGES-1:0]           page_present_i,
           mbp_regbus_if.slave                           ctl_bus,
    input  logic                                         host_req_i,
    input  logic                                         host_we_i,
    input  logic               [   REG_AW-1:0]           host_addr_i,
    input  logic               [     XLEN-1:0]           host_wdata_i,
    output logic                                         host_gnt_o,
    output logic                                         host_err_o,
    output logic               [     XLEN-1:0]           host_rdata_o,
    output logic               [NUM_PAGES-1:0]           page_req_o,
    output logic                                         page_we_o,
    output logic                                         page_host_o,
    output logic               [   REG_AW-1:0]           page_addr_o,
    output logic               [     XLEN-1:0]           page_wdata_o,
    input  logic               [NUM_PAGES-1:0]           page_err_i,
    input  logic               [NUM_PAGES-1:0][XLEN-1:0] page_rdata_i
);

  localparam int unsigned PAGE_SEL_W = 4;

  logic                  req;
  logic                  host_sel;
  logic [PAGE_SEL_W-1:0] page;
  logic                  page_known;
  logic                  page_blocked;
  logic                  absent;
  logic                  err;
  logic [ NUM_PAGES-1:0] read_page_q;
  logic [      XLEN-1:0] rdata;

  // Pages padded to the full select range
  localparam int unsigned ALL_PAGES = 2 ** PAGE_SEL_W;

  logic [ALL_PAGES-1:0] present_all;
  logic [ALL_PAGES-1:0] err_all;

  assign present_all  = ALL_PAGES'(page_present_i);
  assign err_all      = ALL_PAGES'(page_err_i);

  // Arbitration
  assign host_sel     = !ctl_bus.req;
  assign req          = ctl_bus.req || host_req_i;
  assign host_gnt_o   = host_req_i && !ctl_bus.req;

  assign page_we_o    = host_sel ? host_we_i : ctl_bus.we;
  assign page_host_o  = host_sel;
  assign page_addr_o  = host_sel ? host_addr_i : ctl_bus.addr;
  assign page_wdata_o = host_sel ? host_wdata_i : ctl_bus.wdata;

  // Page decode
  assign page         = page_addr_o[REG_AW-1:PAGE_AW];
  assign page_known   = (32'(page) < NUM_PAGES);

  // Pages of the core reset scope refuse the host while the core is in reset
  always_comb begin
    page_blocked = 1'b0;
    if (host_sel && core_in_reset_i) begin
      unique case (page)
        PAGE_VALU, PAGE_VMAC, PAGE_CGEN: page_blocked = 1'b1;
        PAGE_EVT: page_blocked = (page_addr_o[PAGE_AW-1:0] >= EVT_TRIG_BASE);
        default: page_blocked = 1'b0;
      endcase
    end
  end

  assign absent = page_known && !present_all[page];

  always_comb begin
    page_req_o = '0;
    if (req && page_known && !page_blocked && !absent) begin
      page_req_o[page] = 1'b1;
    end
  end

  // An absent unit's page reads as zero and ignores writes
  always_comb begin
    if (!page_known || page_blocked) begin
      err = 1'b1;
    end else if (absent) begin
      err = 1'b0;
    end else begin
      err = err_all[page];
    end
  end

  assign ctl_bus.err = ctl_bus.req && err;
  assign host_err_o  = host_gnt_o && err;

  // Read return. The page is kept one-hot so that the return is one AND-OR
  // level, because the controller writes it to its register file in this
  // cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_page_q <= '0;
    end else begin
      read_page_q <= page_we_o ? '0 : page_req_o;
    end
  end

  always_comb begin
    rdata = '0;
    for (int p = 0; p < NUM_PAGES; p++) begin
      rdata |= {XLEN{read_page_q[p]}} & page_rdata_i[p];
    end
  end

  assign ctl_bus.rdata = rdata;
  assign host_rdata_o  = rdata;

endmodule
