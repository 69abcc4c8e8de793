// ============================================================================
// mbp_tb_known_checker.sv  Known outputs after a hard reset
// ============================================================================

module mbp_tb_known_checker #(
    parameter int unsigned REPORT_LIMIT = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Host slave
    input logic        s_axil_awready_i,
    input logic        s_axil_wready_i,
    input logic [ 1:0] s_axil_bresp_i,
    input logic        s_axil_bvalid_i,
    input logic        s_axil_arready_i,
    input logic [31:0] s_axil_rdata_i,
    input logic [ 1:0] s_axil_rresp_i,
    input logic        s_axil_rvalid_i,

    // DMA master
    input logic [  3:0] m_axi_awid_i,
    input logic [ 31:0] m_axi_awaddr_i,
    input logic [  7:0] m_axi_awlen_i,
    input logic [  2:0] m_axi_awsize_i,
    input logic [  1:0] m_axi_awburst_i,
    input logic [  3:0] m_axi_awcache_i,
    input logic [  2:0] m_axi_awprot_i,
    input logic         m_axi_awvalid_i,
    input logic [127:0] m_axi_wdata_i,
    input logic [ 15:0] m_axi_wstrb_i,
    input logic         m_axi_wlast_i,
    input logic         m_axi_wvalid_i,
    input logic         m_axi_bready_i,
    input logic [  3:0] m_axi_arid_i,
    input logic [ 31:0] m_axi_araddr_i,
    input logic [  7:0] m_axi_arlen_i,
    input logic [  2:0] m_axi_arsize_i,
    input logic [  1:0] m_axi_arburst_i,
    input logic [  3:0] m_axi_arcache_i,
    input logic [  2:0] m_axi_arprot_i,
    input logic         m_axi_arvalid_i,
    input logic         m_axi_rready_i,

    // Antenna inputs and interrupt
    input logic s_axis_ant0_tready_i,
    input logic s_axis_ant1_tready_i,
    input logic s_axis_ant2_tready_i,
    input logic s_axis_ant3_tready_i,
    input logic irq_i
);

  import mbp_tb_pkg::*;

  longint unsigned checked_cycles = 0;
  longint unsigned unknown_cycles = 0;

  function automatic void judge(inout string unknown, input string name, input bit is_unknown);
    if (is_unknown) unknown = {unknown, " ", name};
  endfunction

  // ==========================================================================
  // Check of every cycle out of reset
  // ==========================================================================

  // Outputs are judged at the falling edge. Cell flops of a netlist change
  // in the active region of the rising edge, so a process woken there would
  // race them.
  always @(negedge clk_i) begin
    string unknown;
    if (rst_ni === 1'b1) begin
      unknown = "";

      // Valid, ready, tready and the interrupt in every cycle
      judge(unknown, "s_axil_awready_o", $isunknown(s_axil_awready_i));
      judge(unknown, "s_axil_wready_o", $isunknown(s_axil_wready_i));
      judge(unknown, "s_axil_bvalid_o", $isunknown(s_axil_bvalid_i));
      judge(unknown, "s_axil_arready_o", $isunknown(s_axil_arready_i));
      judge(unknown, "s_axil_rvalid_o", $isunknown(s_axil_rvalid_i));
      judge(unknown, "m_axi_awvalid_o", $isunknown(m_axi_awvalid_i));
      judge(unknown, "m_axi_wvalid_o", $isunknown(m_axi_wvalid_i));
      judge(unknown, "m_axi_bready_o", $isunknown(m_axi_bready_i));
      judge(unknown, "m_axi_arvalid_o", $isunknown(m_axi_arvalid_i));
      judge(unknown, "m_axi_rready_o", $isunknown(m_axi_rready_i));
      judge(unknown, "s_axis_ant0_tready_o", $isunknown(s_axis_ant0_tready_i));
      judge(unknown, "s_axis_ant1_tready_o", $isunknown(s_axis_ant1_tready_i));
      judge(unknown, "s_axis_ant2_tready_o", $isunknown(s_axis_ant2_tready_i));
      judge(unknown, "s_axis_ant3_tready_o", $isunknown(s_axis_ant3_tready_i));
      judge(unknown, "irq_o", $isunknown(irq_i));

      // Payloads wherever their valid is not a known 0
      judge(unknown, "s_axil_bresp_o", s_axil_bvalid_i !== 1'b0 && $isunknown(s_axil_bresp_i));
      judge(unknown, "s_axil_rdata_o", s_axil_rvalid_i !== 1'b0 && $isunknown(s_axil_rdata_i));
      judge(unknown, "s_axil_rresp_o", s_axil_rvalid_i !== 1'b0 && $isunknown(s_axil_rresp_i));
      judge(unknown, "m_axi_aw payload", m_axi_awvalid_i !== 1'b0 && $isunknown(
            {
              m_axi_awid_i,
              m_axi_awaddr_i,
              m_axi_awlen_i,
              m_axi_awsize_i,
              m_axi_awburst_i,
              m_axi_awcache_i,
              m_axi_awprot_i
            }
            ));
      judge(unknown, "m_axi_w payload", m_axi_wvalid_i !== 1'b0 && $isunknown(
            {m_axi_wdata_i, m_axi_wstrb_i, m_axi_wlast_i}));
      judge(unknown, "m_axi_ar payload", m_axi_arvalid_i !== 1'b0 && $isunknown(
            {
              m_axi_arid_i,
              m_axi_araddr_i,
              m_axi_arlen_i,
              m_axi_arsize_i,
              m_axi_arburst_i,
              m_axi_arcache_i,
              m_axi_arprot_i
            }
            ));

      checked_cycles++;
      if (unknown != "") begin
        unknown_cycles++;
        if (unknown_cycles <= REPORT_LIMIT) begin
          note_error($sformatf(
                     "%m: unknown output in cycle %0d out of reset:%s", checked_cycles, unknown));
        end
      end
    end
  end

  // ==========================================================================
  // Summary
  // ==========================================================================

  // A run that never left reset has checked nothing, and fails
  function automatic void finish();
    $display("known outputs: %0d cycles out of reset checked, %0d with an unknown output",
             checked_cycles, unknown_cycles);
    if (checked_cycles == 0) note_error($sformatf("%m: no cycle out of reset was checked"));
    if (unknown_cycles > REPORT_LIMIT) begin
      note_error($sformatf("%m: %0d cycles with an unknown output", unknown_cycles));
    end
  endfunction

endmodule
