// ============================================================================
// mbp_dma_bank.sv  DMA bank port sequencer
// ============================================================================

module mbp_dma_bank
  import mbp_pkg::*;
  import mbp_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic clear_i,
    input logic run_i,

    // Load rows, written to the bank
    input logic                   load_valid_i,
    input dma_step_t              load_step_i,
    input logic      [AXI_DW-1:0] load_row_i,

    // Save rows, read from the bank
    input  logic      save_valid_i,
    input  dma_step_t save_step_i,
    output logic      save_ready_o,

    mbp_bank_if.port bank_port,

    // Results
    output logic                  fault_o,
    output logic [DMA_SLOT_W-1:0] fault_slot_o,
    output logic                  complete_o,
    output logic                  row_valid_o,
    output logic [    AXI_DW-1:0] row_o,
    output logic                  idle_o
);

  localparam logic [STRIDE_W-1:0] UNIT_STRIDE = STRIDE_W'(1);

  dma_step_t step;
  logic      present;

  // Steps in the bank pipeline, one stage a cycle after presentation
  logic      entered_q;
  dma_step_t entered_step_q;
  logic      checked_q;
  // Only the slot, direction and end mark are needed after entry
  /* verilator lint_off UNUSEDSIGNAL */
  dma_step_t checked_step_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      returning_q;

  // ==========================================================================
  // Step presentation
  // ==========================================================================

  // Directions never overlap in the bank, so a waiting load row only blocks
  // a save row at a direction change
  assign present = run_i && (load_valid_i || save_valid_i);
  assign step = load_valid_i ? load_step_i : save_step_i;
  assign save_ready_o = run_i && !load_valid_i;

  always_comb begin
    bank_port.req = present;
    bank_port.open = step.open;
    bank_port.write = step.write;
    bank_port.bank = step.bank;
    bank_port.desc = '0;
    bank_port.desc.offset = step.offset;
    bank_port.desc.stride = UNIT_STRIDE;
    bank_port.desc.mode = AMODE_LINEAR;
    bank_port.count = DMA_STEP_COUNT;
    bank_port.wdata = load_row_i;
  end

  // ==========================================================================
  // Refusal and read data
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      entered_q   <= 1'b0;
      checked_q   <= 1'b0;
      returning_q <= 1'b0;
    end else begin
      entered_q   <= present;
      checked_q   <= entered_q;
      returning_q <= checked_q && !checked_step_q.write && !bank_port.refused;
    end
  end

  always_ff @(posedge clk_i) begin
    entered_step_q <= step;
    checked_step_q <= entered_step_q;
  end

  assign fault_o = checked_q && bank_port.refused;
  assign fault_slot_o = checked_step_q.slot;
  assign complete_o = checked_q && !bank_port.refused && checked_step_q.write
      && checked_step_q.last;

  assign row_valid_o = returning_q && bank_port.rvalid;
  assign row_o = bank_port.rdata;

  assign idle_o = !entered_q && !checked_q && !returning_q;

endmodule
