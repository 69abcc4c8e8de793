// ============================================================================
// mbp_ctl_mul.sv  Two-stage 32x32 multiplier, execute and memory
// ============================================================================

module mbp_ctl_mul
  import mbp_pkg::*;
(
    input logic clk_i,

    // Execute
    input logic            advance_i,
    input logic [     1:0] kind_i,
    input logic [XLEN-1:0] a_i,
    input logic [XLEN-1:0] b_i,

    // Memory
    output logic [XLEN-1:0] product_o
);

  localparam int unsigned HALF = XLEN / 2;
  localparam int unsigned PP_W = 2 * (HALF + 1);

  logic                     a_signed;
  logic                     b_signed;
  logic signed [    HALF:0] a_high;
  logic signed [    HALF:0] b_high;
  logic signed [    HALF:0] a_low;
  logic signed [    HALF:0] b_low;

  logic signed [  PP_W-1:0] low_low_q;
  logic signed [  PP_W-1:0] low_high_q;
  logic signed [  PP_W-1:0] high_low_q;
  logic signed [  PP_W-1:0] high_high_q;
  logic                     upper_q;

  logic signed [2*XLEN-1:0] low_low;
  logic signed [2*XLEN-1:0] low_high;
  logic signed [2*XLEN-1:0] high_low;
  logic signed [2*XLEN-1:0] high_high;
  logic signed [2*XLEN-1:0] sum;

  // ==========================================================================
  // Execute: four 17x17 partial products
  // ==========================================================================

  // MUL 00, MULH 01, MULHSU 10, MULHU 11
  assign a_signed = (kind_i != 2'b11);
  assign b_signed = (kind_i == 2'b01);

  assign a_high   = {a_signed && a_i[XLEN-1], a_i[XLEN-1:HALF]};
  assign b_high   = {b_signed && b_i[XLEN-1], b_i[XLEN-1:HALF]};
  assign a_low    = {1'b0, a_i[HALF-1:0]};
  assign b_low    = {1'b0, b_i[HALF-1:0]};

  // Data path flops only, so no reset
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      low_low_q   <= a_low * b_low;
      low_high_q  <= a_low * b_high;
      high_low_q  <= a_high * b_low;
      high_high_q <= a_high * b_high;
      upper_q     <= (kind_i != 2'b00);
    end
  end

  // ==========================================================================
  // Memory: sum and select
  // ==========================================================================
  assign low_low = {{(2 * XLEN - PP_W) {low_low_q[PP_W-1]}}, low_low_q};
  assign low_high = {{(2 * XLEN - PP_W) {low_high_q[PP_W-1]}}, low_high_q};
  assign high_low = {{(2 * XLEN - PP_W) {high_low_q[PP_W-1]}}, high_low_q};
  assign high_high = {{(2 * XLEN - PP_W) {high_high_q[PP_W-1]}}, high_high_q};

  assign sum = low_low + (low_high <<< HALF) + (high_low <<< HALF) + (high_high <<< XLEN);

  assign product_o = upper_q ? sum[2*XLEN-1:XLEN] : sum[XLEN-1:0];

endmodule
