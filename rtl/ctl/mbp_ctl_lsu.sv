// ============================================================================
// mbp_ctl_lsu.sv  Load and store checks, lanes and load alignment
// ============================================================================

module mbp_ctl_lsu
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    // Execute
    input  logic            load_i,
    input  logic            store_i,
    input  logic [     1:0] size_i,
    // Bits 12:2 go to the DTCM from the MEM register
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [XLEN-1:0] addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [XLEN-1:0] store_data_i,
    output logic            misaligned_o,
    output logic            fault_o,
    output logic            dtcm_o,
    output logic            regs_o,
    output logic [     3:0] strobe_o,
    output logic [XLEN-1:0] wdata_o,

    // Writeback
    input  logic [     2:0] wb_funct3_i,
    input  logic [     1:0] wb_offset_i,
    input  logic            wb_regs_i,
    input  logic [XLEN-1:0] wb_dtcm_rdata_i,
    input  logic [XLEN-1:0] wb_regs_rdata_i,
    output logic [XLEN-1:0] wb_load_data_o
);

  localparam logic [XLEN-DTCM_AW-1:0] DTCM_PAGE = (XLEN - DTCM_AW)'(DTCM_BASE >> DTCM_AW);
  localparam logic [XLEN-REG_AW-1:0] REG_PAGE = (XLEN - REG_AW)'(REG_BASE >> REG_AW);

  logic            access;
  logic [XLEN-1:0] word;
  logic [    15:0] shifted;

  // ==========================================================================
  // Address checks
  // ==========================================================================
  assign access = load_i || store_i;

  always_comb begin
    unique case (size_i)
      SIZE_BYTE: misaligned_o = 1'b0;
      SIZE_HALF: misaligned_o = access && addr_i[0];
      default:   misaligned_o = access && (addr_i[1:0] != 2'b00);
    endcase
  end

  assign dtcm_o  = (addr_i[XLEN-1:DTCM_AW] == DTCM_PAGE);
  assign regs_o  = (addr_i[XLEN-1:REG_AW] == REG_PAGE);

  // Only word accesses reach the register bus
  assign fault_o = access && !misaligned_o && !(dtcm_o || (regs_o && size_i == SIZE_WORD));

  // ==========================================================================
  // Store lanes
  // ==========================================================================
  always_comb begin
    unique case (size_i)
      SIZE_BYTE: begin
        strobe_o = 4'b0001 << addr_i[1:0];
        wdata_o  = {4{store_data_i[7:0]}};
      end
      SIZE_HALF: begin
        strobe_o = addr_i[1] ? 4'b1100 : 4'b0011;
        wdata_o  = {2{store_data_i[15:0]}};
      end
      default: begin
        strobe_o = 4'b1111;
        wdata_o  = store_data_i;
      end
    endcase
  end

  // ==========================================================================
  // Load alignment
  // ==========================================================================
  assign word    = wb_regs_i ? wb_regs_rdata_i : wb_dtcm_rdata_i;
  assign shifted = 16'(word >> {wb_offset_i, 3'b000});

  always_comb begin
    unique case (wb_funct3_i)
      3'b000:  wb_load_data_o = {{24{shifted[7]}}, shifted[7:0]};
      3'b001:  wb_load_data_o = {{16{shifted[15]}}, shifted[15:0]};
      3'b100:  wb_load_data_o = {24'd0, shifted[7:0]};
      3'b101:  wb_load_data_o = {16'd0, shifted[15:0]};
      default: wb_load_data_o = word;
    endcase
  end

endmodule
