// ============================================================================
// mbp_dfe_regs.sv  DFE register page of the channels and the group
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
    input index_t [NUM_CHANNELS-1:0] lost_index_i,

    // Resampler time
    input logic [NUM_CHANNELS-1:0][RS_WORD_W-1:0] time_int_i,
    input logic [NUM_CHANNELS-1:0][RS_WORD_W-1:0] time_frac_i
);

  localparam int unsigned CH_LSB = 8;
  localparam int unsigned CH_W = CHANNEL_W;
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
  logic                  in_group;
  logic                  is_coef;
  logic [COEF_IDX_W-1:0] coef_index;
  logic                  channel_known;
  logic                  group_known;
  logic                  known;
  logic                  write;
  logic                  read;

  assign offset = regbus.addr[PAGE_AW-1:0];
  assign reg_offset = offset[REG_W-1:0];
  assign channel = offset[CH_LSB+:CH_W];
  assign in_range = offset[PAGE_AW-1:CH_LSB+CH_W] == '0;
  assign in_group = offset[PAGE_AW-1:CH_LSB] == DFE_GROUP_PAGE;
  // The coefficients span 0x40 to 0xBC, so the index is the word offset less 16
  assign is_coef    = (reg_offset >= DFE_COEF_BASE) && (reg_offset < COEF_END)
                   && (reg_offset[1:0] == WORD);
  assign coef_index = reg_offset[COEF_IDX_W+1:2] ^ COEF_BASE_WORD;
  assign write = regbus.req && regbus.we && known;
  assign read = regbus.req && !regbus.we && known;

  always_comb begin
    unique case (reg_offset)
      DFE_CTRL, DFE_TAPS, DFE_BUF, DFE_BUF_BASE, DFE_COUNT_LO, DFE_COUNT_HI, DFE_STATUS,
          DFE_LOST_LO, DFE_LOST_HI, DFE_RS_CTRL, DFE_RS_STEP, DFE_RS_TAU0, DFE_RS_TIME_INT,
          DFE_RS_TIME_FRAC:
      channel_known = 1'b1;
      default: channel_known = is_coef;
    endcase
  end

  always_comb begin
    unique case (reg_offset)
      DFE_GROUP_CTRL, DFE_GROUP_MASK, DFE_GROUP_STEP: group_known = 1'b1;
      default: group_known = 1'b0;
    endcase
  end

  assign known = (in_range && channel_known) || (in_group && group_known);

  assign regbus.err = regbus.req && !known;

  // ==========================================================================
  // Group writes
  // ==========================================================================
  logic                    group_ctrl_write;
  logic                    group_step_write;
  logic [NUM_CHANNELS-1:0] group_channels;
  logic [NUM_CHANNELS-1:0] group_mask_q;

  assign group_ctrl_write = write && in_group && (reg_offset == DFE_GROUP_CTRL);
  assign group_step_write = write && in_group && (reg_offset == DFE_GROUP_STEP);
  assign group_channels   = regbus.wdata[GROUP_CHANNELS_LSB+:NUM_CHANNELS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_mask_q <= '0;
    end else if (write && in_group && (reg_offset == DFE_GROUP_MASK)) begin
      group_mask_q <= regbus.wdata[NUM_CHANNELS-1:0];
    end
  end

  // ==========================================================================
  // Channel registers
  // ==========================================================================
  dfe_cfg_t  [NUM_CHANNELS-1:0]                cfg_q;
  coef_set_t [NUM_CHANNELS-1:0]                coefs_q;
  logic      [NUM_CHANNELS-1:0]                overrun_q;
  index_t    [NUM_CHANNELS-1:0]                lost_q;
  logic      [NUM_CHANNELS-1:0][RS_WORD_W-1:0] frac_capture_q;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    logic selected;
    logic group_ctrl;
    logic group_step;

    assign selected   = write && in_range && (channel == CH_W'(c));
    assign group_ctrl = group_ctrl_write && group_channels[c];
    assign group_step = group_step_write && group_mask_q[c];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cfg_q[c]         <= '0;
        cfg_q[c].reset   <= 1'b1;
        cfg_q[c].taps    <= TAPS_W'(1);
        cfg_q[c].rs_step <= RS_STEP_UNITY;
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
          DFE_RS_CTRL:  cfg_q[c].rs_enable <= regbus.wdata[RS_CTRL_ENABLE];
          DFE_RS_STEP:  cfg_q[c].rs_step <= regbus.wdata;
          DFE_RS_TAU0:  cfg_q[c].rs_tau0 <= regbus.wdata;
          default: ;
        endcase
      end else begin
        if (group_ctrl && regbus.wdata[GROUP_WRITE_ENABLE]) begin
          cfg_q[c].enable <= regbus.wdata[GROUP_ENABLE];
        end
        if (group_ctrl && regbus.wdata[GROUP_WRITE_RESET]) begin
          cfg_q[c].reset <= regbus.wdata[GROUP_RESET];
        end
        if (group_step) begin
          cfg_q[c].rs_step <= regbus.wdata;
        end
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

    // A read of the integer part holds the fraction of the same cycle
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        frac_capture_q[c] <= '0;
      end else if (read && in_range && (channel == CH_W'(c)) && (reg_offset == DFE_RS_TIME_INT)) begin
        frac_capture_q[c] <= time_frac_i[c];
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
    if (in_group) begin
      if (reg_offset == DFE_GROUP_MASK) begin
        read_value[NUM_CHANNELS-1:0] = group_mask_q;
      end
    end else begin
      unique case (reg_offset)
        DFE_CTRL: begin
          read_value[DFE_CTRL_ENABLE]             = read_cfg.enable;
          read_value[DFE_CTRL_RESET]              = read_cfg.reset;
          read_value[DFE_CTRL_DECIM_LSB+:DECIM_W] = read_cfg.decim_log2;
        end
        DFE_TAPS:         read_value[TAPS_W-1:0] = read_cfg.taps;
        DFE_BUF: begin
          read_value[BUF_FIRST_LSB+:BANK_W]  = read_cfg.first_bank;
          read_value[BUF_SECOND_LSB+:BANK_W] = read_cfg.second_bank;
          read_value[BUF_SEG_LSB+:SEG_W]     = read_cfg.seg_log2;
        end
        DFE_BUF_BASE:     read_value[OFFSET_W-1:0] = read_cfg.base;
        DFE_COUNT_LO:     read_value = read_count[INDEX_LO_W-1:0];
        DFE_COUNT_HI:     read_value[INDEX_HI_W-1:0] = read_count[SAMPLE_INDEX_W-1:INDEX_LO_W];
        DFE_STATUS:       read_value[DFE_STATUS_OVERRUN] = overrun_q[channel];
        DFE_LOST_LO:      read_value = read_lost[INDEX_LO_W-1:0];
        DFE_LOST_HI:      read_value[INDEX_HI_W-1:0] = read_lost[SAMPLE_INDEX_W-1:INDEX_LO_W];
        DFE_RS_CTRL:      read_value[RS_CTRL_ENABLE] = read_cfg.rs_enable;
        DFE_RS_STEP:      read_value = read_cfg.rs_step;
        DFE_RS_TAU0:      read_value = read_cfg.rs_tau0;
        DFE_RS_TIME_INT:  read_value = time_int_i[channel];
        DFE_RS_TIME_FRAC: read_value = frac_capture_q[channel];
        default:          read_value[FIR_COEF_W-1:0] = coefs_q[channel][coef_index];
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (read) begin
      rdata_q <= read_value;
    end else begin
      rdata_q <= '0;
    end
  end

  assign regbus.rdata = rdata_q;

endmodule
