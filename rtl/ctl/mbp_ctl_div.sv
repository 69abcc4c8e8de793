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
  logic [         XLEN:0] difference;
  logic                   iterate;

  // ==========================================================================
  // Operand set-up, first cycle
  // ==========================================================================

  // DIV 00, DIVU 01, REM 10, REMU 11
  assign is_signed   = !kind_i[0];
  assign a_negative  = is_signed && a_i[XLEN-1];
  assign b_negative  = is_signed && b_i[XLEN-1];
  assign a_magnitude = a_negative ? -a_i : a_i;
  assign b_magnitude = b_negative ? -b_i : b_i;

  // ==========================================================================
  // Restoring step
  // ==========================================================================
  assign iterate    = (count_q != '0) && (count_q != LAST_COUNT);
  assign shifted    = {remainder_q, quotient_q[XLEN-1]};
  assign difference = shifted - {1'b0, divisor_q};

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

  always_ff @(posedge clk_i) begin
    if (start_i) begin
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
  assign busy_o = (count_q != '0);
  assign last_o = (count_q == LAST_COUNT);

  always_comb begin
    if (want_remainder_q) begin
      result_o = negate_remainder_q ? -remainder_q : remainder_q;
    end else begin
      result_o = negate_quotient_q ? -quotient_q : quotient_q;
    end
  end

endmodule
