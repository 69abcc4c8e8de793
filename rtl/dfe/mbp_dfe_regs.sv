// ============================================================================
// mbp_dfe_regs.sv  DFE register page of both channels
// ============================================================================

module mbp_dfe_regs
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mbp_regbus_if.slave regbus,

    // Channel configuration
    output dfe_cfg_t  [NUM_CHANNELS-1:0] cfg_o,
    output coef_set_t [NUM_CHANNELS-1:0] coefs_o,

    // Sample counters, written only in channel reset
    output logic   [NUM_CHANNELS-1:0] count_lo_we_o,
    output logic   [NUM_CHANNELS-1:0] count_hi_we_o,
    input  index_t [NUM_CHANNELS-1:0] count_i,

    // Overruns
    input logic   [NUM_CHANNELS-1:0] overrun_i,
    input index_t [NUM_CHANNELS-1:0] lost_index_i
);

  localparam int unsigned CH_LSB = 8;
  localparam int unsigned CH_W = 1;
  localparam int unsigned REG_W = 8;
  localparam logic [1:0] WORD = 2'b00;
  localparam logic [REG_W-1:0] COEF_END = DFE_COEF_BASE + REG_W'(4 * NUM_COEFS);
  localparam logic [COEF_IDX_W-1:0] COEF_BASE_WORD = DFE_COEF_BASE[COEF_IDX_W+1:2];

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic [   PAGE_AW-1:0] offset;
  logic [     REG_W-1:0] reg_offset;
  logic [      CH_W-1:0] channel;
  logic                  in_range;
  logic                  is_coef;
  logic [COEF_IDX_W-1:0] coef_index;
  logic                  known;
  logic                  write;

  assign offset = regbus.addr[PAGE_AW-1:0];
  assign reg_offset = offset[REG_W-1:0];
  assign channel = offset[CH_LSB+:CH_W];
  assign in_range = offset[PAGE_AW-1:CH_LSB+CH_W] == '0;
  // The coefficients span 0x40 to 0xBC, so the index is the word offset less 16
  assign is_coef    = (reg_offset >= DFE_COEF_BASE) && (reg_offset < COEF_END)
                   && (reg_offset[1:0] == WORD);
  assign coef_index = reg_offset[COEF_IDX_W+1:2] ^ COEF_BASE_WORD;
  assign write = regbus.req && regbus.we && known;

  always_comb begin
    unique case (reg_offset)
      DFE_CTRL, DFE_TAPS, DFE_BUF, DFE_BUF_BASE, DFE_COUNT_LO, DFE_COUNT_HI, DFE_STATUS,
          DFE_LOST_LO, DFE_LOST_HI:
      known = in_range;
      default: known = in_range && is_coef;
    endcase
  end

  assign regbus.err = regbus.req && !known;

  // ==========================================================================
  // Channel registers
  // ==========================================================================
  dfe_cfg_t  [NUM_CHANNELS-1:0] cfg_q;
  coef_set_t [NUM_CHANNELS-1:0] coefs_q;
  logic      [NUM_CHANNELS-1:0] overrun_q;
  index_t    [NUM_CHANNELS-1:0] lost_q;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    logic selected;

    assign selected = write && (channel == CH_W'(c));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cfg_q[c]       <= '0;
        cfg_q[c].reset <= 1'b1;
        cfg_q[c].taps  <= TAPS_W'(1);
      end else if (selected) begin
        unique case (reg_offset)
          DFE_CTRL: begin
            cfg_q[c].enable     <= regbus.wdata[DFE_CTRL_ENABLE];
            cfg_q[c].reset      <= regbus.wdata[DFE_CTRL_RESET];
            cfg_q[c].decim_log2 <= regbus.wdata[DFE_CTRL_DECIM_LSB+:DECIM_W];
          end
          DFE_TAPS: cfg_q[c].taps <= regbus.wdata[TAPS_W-1:0];
          DFE_BUF: begin
            cfg_q[c].first_bank  <= regbus.wdata[BUF_FIRST_LSB+:BANK_W];
            cfg_q[c].second_bank <= regbus.wdata[BUF_SECOND_LSB+:BANK_W];
            cfg_q[c].seg_log2    <= regbus.wdata[BUF_SEG_LSB+:SEG_W];
          end
          DFE_BUF_BASE: cfg_q[c].base <= regbus.wdata[OFFSET_W-1:0];
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        coefs_q[c] <= '0;
      end else if (selected && is_coef) begin
        coefs_q[c][coef_index] <= regbus.wdata[FIR_COEF_W-1:0];
      end
    end

    assign count_lo_we_o[c] = selected && (reg_offset == DFE_COUNT_LO);
    assign count_hi_we_o[c] = selected && (reg_offset == DFE_COUNT_HI);

    // An overrun in the cycle of a clearing write keeps the bit set
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        overrun_q[c] <= 1'b0;
        lost_q[c]    <= '0;
      end else begin
        if (overrun_i[c]) begin
          overrun_q[c] <= 1'b1;
        end else if (selected && (reg_offset == DFE_STATUS) && regbus.wdata[DFE_STATUS_OVERRUN]) begin
          overrun_q[c] <= 1'b0;
        end
        if (overrun_i[c] && !overrun_q[c]) begin
          lost_q[c] <= lost_index_i[c];
        end
      end
    end
  end

  assign cfg_o   = cfg_q;
  assign coefs_o = coefs_q;

  // ==========================================================================
  // Read data
  // ==========================================================================
  dfe_cfg_t            read_cfg;
  index_t              read_count;
  index_t              read_lost;
  logic     [XLEN-1:0] read_value;
  logic     [XLEN-1:0] rdata_q;

  assign read_cfg   = cfg_q[channel];
  assign read_count = count_i[channel];
  assign read_lost  = lost_q[channel];

  always_comb begin
    read_value = '0;
    unique case (reg_offset)
      DFE_CTRL: begin
        read_value[DFE_CTRL_ENABLE]             = read_cfg.enable;
        read_value[DFE_CTRL_RESET]              = read_cfg.reset;
        read_value[DFE_CTRL_DECIM_LSB+:DECIM_W] = read_cfg.decim_log2;
      end
      DFE_TAPS:     read_value[TAPS_W-1:0] = read_cfg.taps;
      DFE_BUF: begin
        read_value[BUF_FIRST_LSB+:BANK_W]  = read_cfg.first_bank;
        read_value[BUF_SECOND_LSB+:BANK_W] = read_cfg.second_bank;
        read_value[BUF_SEG_LSB+:SEG_W]     = read_cfg.seg_log2;
      end
      DFE_BUF_BASE: read_value[OFFSET_W-1:0] = read_cfg.base;
      DFE_COUNT_LO: read_value = read_count[INDEX_LO_W-1:0];
      DFE_COUNT_HI: read_value[INDEX_HI_W-1:0] = read_count[SAMPLE_INDEX_W-1:INDEX_LO_W];
      DFE_STATUS:   read_value[DFE_STATUS_OVERRUN] = overrun_q[channel];
      DFE_LOST_LO:  read_value = read_lost[INDEX_LO_W-1:0];
      DFE_LOST_HI:  read_value[INDEX_HI_W-1:0] = read_lost[SAMPLE_INDEX_W-1:INDEX_LO_W];
      default:      read_value[FIR_COEF_W-1:0] = coefs_q[channel][coef_index];
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (regbus.req && !regbus.we && known) begin
      rdata_q <= read_value;
    end else begin
      rdata_q <= '0;
    end
  end

  assign regbus.rdata = rdata_q;

endmodule
