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

    // Memory, lane selects for the next cycle
    input logic       clk_i,
    input logic       mem_load_i,
    input logic       mem_regs_i,
    input logic [2:0] mem_funct3_i,
    input logic [1:0] mem_offset_i,

    // Writeback
    input  logic [XLEN-1:0] wb_dtcm_rdata_i,
    output logic [XLEN-1:0] wb_load_data_o
);

  localparam logic [XLEN-DTCM_AW-1:0] DTCM_PAGE = (XLEN - DTCM_AW)'(DTCM_BASE >> DTCM_AW);
  localparam logic [XLEN-REG_AW-1:0] REG_PAGE = (XLEN - REG_AW)'(REG_BASE >> REG_AW);

  logic            access;

  logic            dtcm_load;
  logic            load_signed;
  logic [     3:0] byte0_sel;
  logic [     1:0] byte1_sel;
  logic            upper_sel;
  logic [     3:0] sign_sel;
  logic [     3:0] byte1_sign_sel;

  logic [     3:0] byte0_sel_q;
  logic [     1:0] byte1_sel_q;
  logic            upper_sel_q;
  logic [     3:0] sign_sel_q;
  logic [     3:0] byte1_sign_sel_q;
  logic [XLEN-1:0] word;
  logic            sign;
  logic            byte1_sign;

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
  // Load lane selects, decided in MEM
  // ==========================================================================

  // The selects are one-hot and registered, because the load data is
  // forwarded into EX in the cycle in which it leaves the macros. Register
  // loads leave every select low. Bits 15:8 have their own sign select, so
  // that no sign net drives all 24 extended bits.
  assign dtcm_load   = mem_load_i && !mem_regs_i;
  assign load_signed = !mem_funct3_i[2];

  always_comb begin
    byte0_sel = '0;
    byte1_sel = '0;
    upper_sel = 1'b0;
    sign_sel = '0;
    byte1_sign_sel = '0;
    if (dtcm_load) begin
      unique case (mem_funct3_i[1:0])
        SIZE_BYTE: begin
          byte0_sel[mem_offset_i] = 1'b1;
          sign_sel[mem_offset_i] = load_signed;
          byte1_sign_sel[mem_offset_i] = load_signed;
        end
        SIZE_HALF: begin
          byte0_sel[{mem_offset_i[1], 1'b0}] = 1'b1;
          byte1_sel[mem_offset_i[1]]         = 1'b1;
          sign_sel[{mem_offset_i[1], 1'b1}]  = load_signed;
        end
        default: begin
          byte0_sel[0] = 1'b1;
          byte1_sel[0] = 1'b1;
          upper_sel    = 1'b1;
        end
      endcase
    end
  end

  // Data path selects only, so no reset
  always_ff @(posedge clk_i) begin
    byte0_sel_q      <= byte0_sel;
    byte1_sel_q      <= byte1_sel;
    upper_sel_q      <= upper_sel;
    sign_sel_q       <= sign_sel;
    byte1_sign_sel_q <= byte1_sign_sel;
  end

  // ==========================================================================
  // Load alignment
  // ==========================================================================

  assign word       = wb_dtcm_rdata_i;
  assign sign       = |(sign_sel_q &{word[31], word[23], word[15], word[7]});
  assign byte1_sign = |(byte1_sign_sel_q &{word[31], word[23], word[15], word[7]});

  always_comb begin
    wb_load_data_o = '0;
    for (int b = 0; b < 4; b++) begin
      wb_load_data_o[7:0] |= {8{byte0_sel_q[b]}} & word[8*b+:8];
    end
    wb_load_data_o[15:8] |= ({8{byte1_sel_q[0]}} & word[15:8]) | ({8{byte1_sel_q[1]}} & word[31:24]) |
        {8{byte1_sign}};
    wb_load_data_o[31:16] |= ({16{upper_sel_q}} & word[31:16]) | {16{sign}};
  end

endmodule
