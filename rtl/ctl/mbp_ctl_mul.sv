// ============================================================================
// mbp_ctl_mul.sv  Two-stage 32x32 multiplier, execute and memory
// ============================================================================

module mbp_ctl_mul
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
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

  localparam int unsigned PROD_W = 2 * XLEN;
  localparam int unsigned ROWS = XLEN + 1;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned BLOCKS = PROD_W / BLOCK_W;

  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned count;
    count = ROWS;
    for (int unsigned l = 0; l < levels; l++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels;
    levels = 0;
    for (int unsigned count = ROWS; count > 2; count = 2 * (count / 3) + count % 3) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  logic                          a_signed;
  logic                          b_signed;
  logic                          a_sign;
  logic                          b_sign;
  logic [  XLEN-1:0]             sign_row;
  logic [  ROWS-1:0][PROD_W-1:0] rows;

  logic [PROD_W-1:0]             sum_q;
  logic [PROD_W-1:0]             carry_q;
  logic                          upper_q;
  logic [BLOCKS-1:0]             block_carry;
  logic [PROD_W-1:0]             product;

  // ==========================================================================
  // Execute: partial products and carry-save tree
  // ==========================================================================

  // MUL 00, MULH 01, MULHSU 10, MULHU 11
  assign a_signed = (kind_i != 2'b11);
  assign b_signed = (kind_i == 2'b01);
  assign a_sign   = a_signed && a_i[XLEN-1];
  assign b_sign   = b_signed && b_i[XLEN-1];

  // Baugh-Wooley rows of the 33-bit operands. The sign terms are inverted
  // in place of a sign extension, so no row is wider than 33 bits, and
  // their correction is the constant 2^33 in row 0. Bits from 2^64 up are
  // dropped.
  for (genvar r = 0; r < XLEN; r++) begin : g_row
    logic [XLEN:0] bits;

    assign bits = {!(a_sign && b_i[r]), a_i & {XLEN{b_i[r]}}};

    if (r == 0) begin : g_first
      assign rows[r] = PROD_W'(bits) | (PROD_W'(1) << (XLEN + 1));
    end else begin : g_other
      assign rows[r] = PROD_W'(bits) << r;
    end
  end

  assign sign_row   = ~(a_i &{XLEN{b_sign}});
  assign rows[XLEN] = PROD_W'(sign_row) << XLEN;

  // Rows are reduced three to two until two are left
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN = rows_after(l);
    localparam int unsigned OUT = rows_after(l + 1);
    localparam int unsigned GROUPS = IN / 3;

    logic [ IN-1:0][PROD_W-1:0] in_rows;
    logic [OUT-1:0][PROD_W-1:0] out_rows;

    if (l == 0) begin : g_first
      assign in_rows = rows;
    end else begin : g_next
      assign in_rows = g_level[l-1].out_rows;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      logic [PROD_W-1:0] x;
      logic [PROD_W-1:0] y;
      logic [PROD_W-1:0] z;

      assign x               = in_rows[3*g];
      assign y               = in_rows[3*g+1];
      assign z               = in_rows[3*g+2];
      assign out_rows[2*g]   = x ^ y ^ z;
      assign out_rows[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 0; r < IN % 3; r++) begin : g_pass
      assign out_rows[2*GROUPS+r] = in_rows[3*GROUPS+r];
    end
  end

  // Data path flops only, so no reset
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      sum_q   <= g_level[LEVELS-1].out_rows[0];
      carry_q <= g_level[LEVELS-1].out_rows[1];
      upper_q <= (kind_i != 2'b00);
    end
  end

  // ==========================================================================
  // Memory: final add and select
  // ==========================================================================

  // Carry-select add in 16-bit blocks. Every block adds both ways from the
  // registers, and only the block carries ripple. This keeps the path short
  // in any adder form, because synthesis trades spare time for area and
  // turned one 64-bit adder into a chain that missed the clock.
  assign block_carry[0] = 1'b0;

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    localparam bit LAST = (b == BLOCKS - 1);
    localparam int unsigned SUM_W = LAST ? BLOCK_W : BLOCK_W + 1;

    logic [BLOCK_W-1:0] sum_part;
    logic [BLOCK_W-1:0] carry_part;
    logic [  SUM_W-1:0] with_zero;
    logic [  SUM_W-1:0] with_one;

    assign sum_part = sum_q[b*BLOCK_W+:BLOCK_W];
    assign carry_part = carry_q[b*BLOCK_W+:BLOCK_W];
    assign with_zero = SUM_W'(prefix_add(ADD_W'(sum_part), ADD_W'(carry_part), 1'b0));
    assign with_one = SUM_W'(prefix_add(ADD_W'(sum_part), ADD_W'(carry_part), 1'b1));

    assign product[b*BLOCK_W+:BLOCK_W] = block_carry[b] ? with_one[BLOCK_W-1:0] :
        with_zero[BLOCK_W-1:0];

    if (!LAST) begin : g_carry
      assign block_carry[b+1] = block_carry[b] ? with_one[BLOCK_W] : with_zero[BLOCK_W];
    end
  end

  assign product_o = upper_q ? product[PROD_W-1:XLEN] : product[XLEN-1:0];

endmodule
