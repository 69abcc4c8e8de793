// ============================================================================
// mbp_dfe_group_cover.sv  Cover points of the channels together
// ============================================================================

module mbp_dfe_group_cover
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register bus of the DFE page
    input logic              reg_req_i,
    input logic              reg_we_i,
    input logic              reg_err_i,
    input logic [REG_AW-1:0] reg_addr_i,
    input logic [  XLEN-1:0] reg_wdata_i,

    // Channel state
    input dfe_cfg_t [NUM_CHANNELS-1:0] cfg_i,
    input logic     [NUM_CHANNELS-1:0] candidate_i,
    input logic     [NUM_CHANNELS-1:0] fe_holds_i,

    // Store requests and yields
    input logic [NUM_CHANNELS-1:0]             request_i,
    input logic [NUM_CHANNELS-1:0][BANK_W-1:0] request_bank_i,
    input logic [NUM_CHANNELS-1:0]             yield_i,

    // Resampler inputs and starts
    input logic [NUM_CHANNELS-1:0] rs_in_valid_i,
    input logic [NUM_CHANNELS-1:0] rs_start_i
);

  // The second output of a filter output starts 3 cycles after the first
  localparam int unsigned SECOND_START = 3;
  localparam int unsigned CH_LSB = 8;
  localparam int unsigned REG_W = 8;

  // ==========================================================================
  // Channels meeting on one bank
  // ==========================================================================
  logic [NUM_CHANNELS-1:0] same_as_first;
  logic                    pair_meets;

  always_comb begin
    pair_meets = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      same_as_first[c] = request_i[c] && (request_bank_i[c] == request_bank_i[0]);
      for (int other = c + 1; other < NUM_CHANNELS; other++) begin
        if (request_i[c] && request_i[other] && (request_bank_i[c] == request_bank_i[other])) begin
          pair_meets = 1'b1;
        end
      end
    end
  end

  cover_bank_meet_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_meets);

  cover_bank_meet_four :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &same_as_first);

  // ==========================================================================
  // Store wait after a hand-over backlog
  // ==========================================================================

  // A backlog starts when an output is ready while FE does not hold its bank,
  // and lasts until the channel has no output left
  logic [NUM_CHANNELS-1:0] backlog_q;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_backlog
    always_ff @(posedge clk_i) begin
      if (!rst_ni || cfg_i[c].reset || !candidate_i[c]) begin
        backlog_q[c] <= 1'b0;
      end else if (!fe_holds_i[c]) begin
        backlog_q[c] <= 1'b1;
      end
    end

    cover_wait_after_backlog :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        backlog_q[c] && request_i[c] && yield_i[c]);
  end

  // ==========================================================================
  // Resampler outputs of one filter output
  // ==========================================================================
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_resamp
    logic resampling;

    assign resampling = cfg_i[c].rs_enable && !cfg_i[c].reset;

    cover_rs_complete_none :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        (resampling && rs_in_valid_i[c]) ##1 (resampling && !rs_start_i[c]));

    cover_rs_complete_two :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        (resampling && rs_in_valid_i[c]) ##1 (resampling && rs_start_i[c])
            ##SECOND_START (resampling && rs_start_i[c]));
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================
  logic [     PAGE_AW-1:0] offset;
  logic                    write;
  logic                    group_page;
  logic                    group_step_write;
  logic [NUM_CHANNELS-1:0] group_mask_q;

  assign offset           = reg_addr_i[PAGE_AW-1:0];
  assign write            = reg_req_i && reg_we_i && !reg_err_i;
  assign group_page       = offset[PAGE_AW-1:CH_LSB] == DFE_GROUP_PAGE;
  assign group_step_write = write && group_page && (offset[REG_W-1:0] == DFE_GROUP_STEP);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_mask_q <= '0;
    end else if (write && group_page && (offset[REG_W-1:0] == DFE_GROUP_MASK)) begin
      group_mask_q <= reg_wdata_i[NUM_CHANNELS-1:0];
    end
  end

  cover_group_ctrl_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write && group_page && (offset[REG_W-1:0] == DFE_GROUP_CTRL));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_step
    logic own_step;
    logic group_step;
    logic running;

    assign own_step   = write && (offset == PAGE_AW'((c << CH_LSB) + DFE_RS_STEP));
    assign group_step = group_step_write && group_mask_q[c];
    assign running    = cfg_i[c].enable && !cfg_i[c].reset && cfg_i[c].rs_enable;

    cover_step_write_running :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (own_step || group_step) && running);
  end

endmodule
