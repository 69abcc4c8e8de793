// ============================================================================
// mbp_ctl_alu.sv  Integer ALU and branch compare
// ============================================================================

module mbp_ctl_alu
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input  ex_op_e            op_i,
    input  logic   [XLEN-1:0] a_i,
    input  logic   [XLEN-1:0] b_i,
    output logic   [XLEN-1:0] result_o,

    // Shift operands, from the shifter's own forward selects
    input logic [   XLEN-1:0] shift_value_i,
    input logic [SHAMT_W-1:0] shift_amount_i,

    input  logic [     2:0] branch_funct3_i,
    input  logic [XLEN-1:0] rs1_i,
    input  logic [XLEN-1:0] rs2_i,
    output logic            branch_taken_o
);

  logic            shift_left;
  logic            shift_fill;
  logic [XLEN-1:0] shift_in;
  logic [XLEN-1:0] shifted;
  logic [XLEN-1:0] shift_out;
  logic            subtract;
  logic [XLEN-1:0] addend;
  logic [XLEN-1:0] rs2_inverse;
  logic [  XLEN:0] sum;
  logic            carry;
  logic            below_signed;
  logic            below_unsigned;
  // Only the carry of the branch compare is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  XLEN:0] difference;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            equal;
  logic            less_signed;
  logic            less_unsigned;

  // One right shifter serves all three shifts, so each shift amount bit
  // drives one row of muxes. A left shift reverses the word on both sides.
  assign shift_left = (op_i == OP_SLL);
  assign shift_fill = (op_i == OP_SRA) && shift_value_i[XLEN-1];

  for (genvar i = 0; i < XLEN; i++) begin : g_reverse
    assign shift_in[i]  = shift_left ? shift_value_i[XLEN-1-i] : shift_value_i[i];
    assign shift_out[i] = shift_left ? shifted[XLEN-1-i] : shifted[i];
  end

  assign shifted = XLEN'($unsigned($signed({shift_fill, shift_in}) >>> shift_amount_i));

  // One adder for add, subtract and set-less-than. Without a borrow the
  // carry-out is set, and operands of unlike sign compare by the sign of a.
  assign subtract = (op_i == OP_SUB) || (op_i == OP_SLT) || (op_i == OP_SLTU);
  assign addend = subtract ? ~b_i : b_i;
  assign sum = (XLEN + 1)'(prefix_add(ADD_W'(a_i), ADD_W'(addend), subtract));
  assign carry = sum[XLEN];
  assign below_unsigned = !carry;
  assign below_signed = (a_i[XLEN-1] != b_i[XLEN-1]) ? a_i[XLEN-1] : !carry;

  always_comb begin
    unique case (op_i)
      OP_SUB:  result_o = sum[XLEN-1:0];
      OP_SLL:  result_o = shift_out;
      OP_SLT:  result_o = {31'd0, below_signed};
      OP_SLTU: result_o = {31'd0, below_unsigned};
      OP_XOR:  result_o = a_i ^ b_i;
      OP_SRL:  result_o = shift_out;
      OP_SRA:  result_o = shift_out;
      OP_OR:   result_o = a_i | b_i;
      OP_AND:  result_o = a_i & b_i;
      default: result_o = sum[XLEN-1:0];
    endcase
  end

  // Branch condition
  assign rs2_inverse   = ~rs2_i;
  assign difference    = (XLEN + 1)'(prefix_add(ADD_W'(rs1_i), ADD_W'(rs2_inverse), 1'b1));
  assign equal         = (rs1_i == rs2_i);
  assign less_unsigned = !difference[XLEN];
  assign less_signed   = (rs1_i[XLEN-1] != rs2_i[XLEN-1]) ? rs1_i[XLEN-1] : !difference[XLEN];

  always_comb begin
    unique case (branch_funct3_i)
      3'b000:  branch_taken_o = equal;
      3'b001:  branch_taken_o = !equal;
      3'b100:  branch_taken_o = less_signed;
      3'b101:  branch_taken_o = !less_signed;
      3'b110:  branch_taken_o = less_unsigned;
      3'b111:  branch_taken_o = !less_unsigned;
      default: branch_taken_o = 1'b0;
    endcase
  end

endmodule
