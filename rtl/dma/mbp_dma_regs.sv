// ============================================================================
// mbp_dma_regs.sv  DMA register page
// ============================================================================

module mbp_dma_regs
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mbp_regbus_if.slave reg_bus,

    // Control
    output logic              start_o,
    output logic              abort_o,
    output logic [AXI_AW-1:4] head_o,

    // Status
    input logic                    busy_i,
    input logic                    done_i,
    input logic                    error_i,
    input dma_cause_e              cause_i,
    input logic       [AXI_AW-1:0] cur_desc_i,
    input logic       [AXI_AW-1:0] err_desc_i,
    input logic       [  XLEN-1:0] done_count_i
);

  logic [PAGE_AW-1:0] offset;
  logic               known;
  logic               write;
  logic [ AXI_AW-1:4] head_q;
  logic [   XLEN-1:0] read_value;
  logic [   XLEN-1:0] rdata_q;

  assign offset = reg_bus.addr[PAGE_AW-1:0];
  assign write  = reg_bus.req && reg_bus.we;

  // Decode
  always_comb begin
    known = 1'b1;
    read_value = '0;
    unique case (offset)
      DMA_CTRL: read_value = '0;
      DMA_HEAD: read_value = {head_q, 4'd0};
      DMA_STATUS: begin
        read_value[DMA_STATUS_BUSY] = busy_i;
        read_value[DMA_STATUS_DONE] = done_i;
        read_value[DMA_STATUS_ERROR] = error_i;
        read_value[DMA_STATUS_CAUSE_LSB+:3] = cause_i;
      end
      DMA_CUR_DESC: read_value = cur_desc_i;
      DMA_ERR_DESC: read_value = err_desc_i;
      DMA_DONE_COUNT: read_value = done_count_i;
      default: known = 1'b0;
    endcase
  end

  assign reg_bus.err = reg_bus.req && !known;

  // Writable state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (write && offset == DMA_HEAD) begin
      head_q <= reg_bus.wdata[AXI_AW-1:4];
    end
  end

  // A write that sets both bits is an abort only, so it never starts a list
  assign start_o = write && offset == DMA_CTRL && reg_bus.wdata[DMA_CTRL_START]
      && !reg_bus.wdata[DMA_CTRL_ABORT];
  assign abort_o = write && offset == DMA_CTRL && reg_bus.wdata[DMA_CTRL_ABORT];
  assign head_o = head_q;

  // Read data
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (reg_bus.req && !reg_bus.we && known) begin
      rdata_q <= read_value;
    end else begin
      rdata_q <= '0;
    end
  end

  assign reg_bus.rdata = rdata_q;

endmodule
