// ============================================================================
// mbp_tb_reset_checker.sv  Port behaviour of every reset scope
// ============================================================================

module mbp_tb_reset_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic core_in_reset_i,

    // Host slave
    input logic [17:0] s_axil_awaddr_i,
    input logic        s_axil_awvalid_i,
    input logic        s_axil_awready_i,
    input logic        s_axil_wvalid_i,
    input logic        s_axil_wready_i,
    input logic [ 1:0] s_axil_bresp_i,
    input logic        s_axil_bvalid_i,
    input logic        s_axil_bready_i,
    input logic [17:0] s_axil_araddr_i,
    input logic        s_axil_arvalid_i,
    input logic        s_axil_arready_i,
    input logic [ 1:0] s_axil_rresp_i,
    input logic        s_axil_rvalid_i,
    input logic        s_axil_rready_i,

    // DMA master
    input logic m_axi_awvalid_i,
    input logic m_axi_awready_i,
    input logic m_axi_wvalid_i,
    input logic m_axi_bready_i,
    input logic m_axi_arvalid_i,
    input logic m_axi_arready_i,
    input logic m_axi_rready_i,

    // Antenna inputs
    input logic s_axis_ant0_tready_i,
    input logic s_axis_ant1_tready_i,
    input logic s_axis_ant2_tready_i,
    input logic s_axis_ant3_tready_i,

    // DMA register writes and status
    input logic        dma_write_i,
    input logic [11:0] dma_offset_i,
    input logic [31:0] dma_wdata_i,
    input logic        dma_busy_i
);

  import mbp_tb_pkg::*;

  localparam logic [11:0] DMA_CTRL_OFFSET = 12'h000;
  localparam int unsigned DMA_CTRL_START = 0;
  localparam int unsigned DMA_CTRL_ABORT = 1;

  // ==========================================================================
  // Hard reset
  // ==========================================================================

  // Reset is synchronous, so the outputs are judged from the second cycle of
  // a reset on. The first cycle still shows the state before the reset edge.
  hard_reset_outputs_low :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !(s_axil_awready_i || s_axil_wready_i ||
      s_axil_bvalid_i || s_axil_arready_i || s_axil_rvalid_i || m_axi_awvalid_i || m_axi_wvalid_i ||
      m_axi_bready_i || m_axi_arvalid_i || m_axi_rready_i || s_axis_ant0_tready_i ||
      s_axis_ant1_tready_i || s_axis_ant2_tready_i || s_axis_ant3_tready_i))
  else
    note_error($sformatf("%m: a ready or valid output is high in hard reset at cycle end %0t", $time
               ));

  // No request stays valid across the reset, so the first cycle after it
  // starts with every valid output low.
  first_cycle_valids_low :
  assert property (@(posedge clk_i) !rst_ni ##1 rst_ni |-> !(s_axil_bvalid_i || s_axil_rvalid_i ||
      m_axi_awvalid_i || m_axi_wvalid_i || m_axi_arvalid_i))
  else note_error($sformatf("%m: a valid output is high in the first cycle after a hard reset"));

  // ==========================================================================
  // Core reset
  // ==========================================================================

  // The gated pages and the TCM windows answer by the core reset state. An
  // access during which that state changed is not judged.
  function automatic bit in_core_scope(input logic [17:0] addr);
    return addr[17:12] inside {6'h24, 6'h25, 6'h26} || (addr[17:12] == 6'h21 && addr[11:8] == 4'h1);
  endfunction

  function automatic bit in_tcm(input logic [17:0] addr);
    return addr < 18'h1_2000;
  endfunction

  logic [17:0] write_addr_q;
  logic        write_open_q;
  logic        write_mixed_q;
  logic        write_reset_q;
  logic [17:0] read_addr_q;
  logic        read_open_q;
  logic        read_mixed_q;
  logic        read_reset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_open_q <= 1'b0;
      read_open_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_i) begin
        write_addr_q  <= s_axil_awaddr_i;
        write_open_q  <= 1'b1;
        write_mixed_q <= 1'b0;
        write_reset_q <= core_in_reset_i;
      end else if (s_axil_bvalid_i && s_axil_bready_i) begin
        write_open_q <= 1'b0;
      end else if (write_open_q && core_in_reset_i != write_reset_q) begin
        write_mixed_q <= 1'b1;
      end

      if (s_axil_arvalid_i && s_axil_arready_i) begin
        read_addr_q  <= s_axil_araddr_i;
        read_open_q  <= 1'b1;
        read_mixed_q <= 1'b0;
        read_reset_q <= core_in_reset_i;
      end else if (s_axil_rvalid_i && s_axil_rready_i) begin
        read_open_q <= 1'b0;
      end else if (read_open_q && core_in_reset_i != read_reset_q) begin
        read_mixed_q <= 1'b1;
      end
    end
  end

  function automatic bit wrong_response(input logic [17:0] addr, input logic in_reset,
                                        input logic [1:0] resp);
    if (in_core_scope(addr) && in_reset) return resp != RESP_SLVERR;
    if (in_tcm(addr) && !in_reset) return resp != RESP_SLVERR;
    return 1'b0;
  endfunction

  // Responses that the core reset state decides
  logic write_judged;
  logic read_judged;
  logic write_wrong;
  logic read_wrong;

  assign write_judged = s_axil_bvalid_i && s_axil_bready_i && write_open_q && !write_mixed_q &&
      write_reset_q == core_in_reset_i;
  assign read_judged = s_axil_rvalid_i && s_axil_rready_i && read_open_q && !read_mixed_q &&
      read_reset_q == core_in_reset_i;
  assign write_wrong = wrong_response(write_addr_q, write_reset_q, s_axil_bresp_i);
  assign read_wrong = wrong_response(read_addr_q, read_reset_q, s_axil_rresp_i);

  core_reset_write_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_judged |-> !write_wrong)
  else
    note_error($sformatf(
               "%m: write 0x%h answered %0d with the core reset at %b",
               write_addr_q,
               s_axil_bresp_i,
               write_reset_q
               ));

  core_reset_read_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_judged |-> !read_wrong)
  else
    note_error($sformatf(
               "%m: read 0x%h answered %0d with the core reset at %b",
               read_addr_q,
               s_axil_rresp_i,
               read_reset_q
               ));

  // ==========================================================================
  // DMA abort
  // ==========================================================================
  logic start_write;
  logic abort_write;
  logic stopping_q;
  logic stop_grace_q;
  logic ar_waiting_q;
  logic aw_waiting_q;
  logic new_request;

  assign start_write = dma_write_i && dma_offset_i == DMA_CTRL_OFFSET &&
      dma_wdata_i[DMA_CTRL_START] && !dma_wdata_i[DMA_CTRL_ABORT];
  assign abort_write = dma_write_i && dma_offset_i == DMA_CTRL_OFFSET &&
      dma_wdata_i[DMA_CTRL_ABORT];

  // The request planned in the cycle of the ABORT write may still appear in
  // the next one, so new requests are refused from the cycle after that.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopping_q   <= 1'b0;
      stop_grace_q <= 1'b0;
      ar_waiting_q <= 1'b0;
      aw_waiting_q <= 1'b0;
    end else begin
      stop_grace_q <= abort_write && dma_busy_i && !stopping_q;
      if (abort_write && dma_busy_i) begin
        stopping_q <= 1'b1;
      end else if (!dma_busy_i) begin
        stopping_q <= 1'b0;
      end
      ar_waiting_q <= m_axi_arvalid_i && !m_axi_arready_i;
      aw_waiting_q <= m_axi_awvalid_i && !m_axi_awready_i;
    end
  end

  // A valid that was not waiting for its handshake is a new request
  assign new_request = (m_axi_arvalid_i && !ar_waiting_q) || (m_axi_awvalid_i && !aw_waiting_q);

  abort_issues_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopping_q && !stop_grace_q |-> !new_request)
  else note_error($sformatf("%m: a new DMA request during an abort at cycle end %0t", $time));

  start_taken_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_write && !dma_busy_i |=> dma_busy_i)
  else note_error($sformatf("%m: a START with BUSY at 0 was not taken at cycle end %0t", $time));

  idle_without_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_write && !dma_busy_i |=> !dma_busy_i)
  else note_error($sformatf("%m: the DMA became busy without a START at cycle end %0t", $time));

  // ==========================================================================
  // Front-end channels
  // ==========================================================================

  // Only the hard reset is judged here. A channel reset or a disabled channel
  // holds its tready low, which the front end's own checker asserts once the
  // front end is built.

endmodule
