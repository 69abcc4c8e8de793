// ============================================================================
// mbp_ctl_div.sv  Fixed-latency radix-2 divider
// ============================================================================

module mbp_ctl_div
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    input logic [     1:0] kind_i,
    input logic [XLEN-1:0] a_i,
    input logic [XLEN-1:0] b_i,

    output logic            busy_o,
    output logic            last_o,
    output logic [XLEN-1:0] result_o
);

  localparam logic [DIV_COUNT_W-1:0] LAST_COUNT = DIV_COUNT_W'(DIV_CYCLES - 1);

  logic [DIV_COUNT_W-1:0] count_q;
  logic [       XLEN-1:0] remainder_q;
  logic [       XLEN-1:0] quotient_q;
  logic [       XLEN-1:0] divisor_q;
  logic                   negate_quotient_q;
  logic                   negate_remainder_q;
  logic                   want_remainder_q;

  logic                   is_signed;
  logic                   a_negative;
  logic                   b_negative;
  logic [       XLEN-1:0] a_magnitude;
  logic [       XLEN-1:0] b_magnitude;

  logic [         XLEN:0] shifted;
  logic [         XLEN:0] divisor_inverse;
  logic [         XLEN:0] difference;
  logic                   iterate;
  logic [       XLEN-1:0] result;
  logic                   negate_result;

  function automatic logic [XLEN-1:0] negate(input logic [XLEN-1:0] value);
    logic [XLEN-1:0] inverse;
    inverse = ~value;
    return XLEN'(prefix_add(ADD_W'(inverse), '0, 1'b1));
  endfunction

  // ==========================================================================
  // Operand set-up, first cycle
  // ==========================================================================

  // DIV 00, DIVU 01, REM 10, REMU 11
  assign is_signed   = !kind_i[0];
  assign a_negative  = is_signed && a_i[XLEN-1];
  assign b_negative  = is_signed && b_i[XLEN-1];
  assign a_magnitude = a_negative ? negate(a_i) : a_i;
  assign b_magnitude = b_negative ? negate(b_i) : b_i;

  // ==========================================================================
  // Restoring step
  // ==========================================================================
  assign iterate    = (count_q != '0) && (count_q != LAST_COUNT);
  assign shifted    = {remainder_q, quotient_q[XLEN-1]};
  assign divisor_inverse = ~{1'b0, divisor_q};
  assign difference = (XLEN + 1)'(prefix_add(ADD_W'(shifted), ADD_W'(divisor_inverse), 1'b1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= DIV_COUNT_W'(1);
    end else if (count_q == LAST_COUNT) begin
      count_q <= '0;
    end else if (count_q != '0) begin
      count_q <= count_q + DIV_COUNT_W'(1);
    end
  end

  // The operands are taken in every idle cycle, so the start decision,
  // which waits for a trap in MEM, drives the counter alone
  always_ff @(posedge clk_i) begin
    if (count_q == '0) begin
      remainder_q        <= '0;
      quotient_q         <= a_magnitude;
      divisor_q          <= b_magnitude;
      negate_quotient_q  <= (a_negative != b_negative) && (b_i != '0);
      negate_remainder_q <= a_negative;
      want_remainder_q   <= kind_i[1];
    end else if (iterate) begin
      if (!difference[XLEN]) begin
        remainder_q <= difference[XLEN-1:0];
        quotient_q  <= {quotient_q[XLEN-2:0], 1'b1};
      end else begin
        remainder_q <= shifted[XLEN-1:0];
        quotient_q  <= {quotient_q[XLEN-2:0], 1'b0};
      end
    end
  end

  // ==========================================================================
  // Result, last cycle
  // ==========================================================================
  assign busy_o        = (count_q != '0);
  assign last_o        = (count_q == LAST_COUNT);

  assign result        = want_remainder_q ? remainder_q : quotient_q;
  assign negate_result = want_remainder_q ? negate_remainder_q : negate_quotient_q;
  assign result_o      = negate_result ? negate(result) : result;

endmodule
