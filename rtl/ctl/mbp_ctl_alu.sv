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

    input  logic [     2:0] branch_funct3_i,
    input  logic [XLEN-1:0] rs1_i,
    input  logic [XLEN-1:0] rs2_i,
    output logic            branch_taken_o
);

  logic [4:0] shamt;
  logic       equal;
  logic       less_signed;
  logic       less_unsigned;

  assign shamt = b_i[4:0];

  always_comb begin
    unique case (op_i)
      OP_SUB:  result_o = a_i - b_i;
      OP_SLL:  result_o = a_i << shamt;
      OP_SLT:  result_o = {31'd0, $signed(a_i) < $signed(b_i)};
      OP_SLTU: result_o = {31'd0, a_i < b_i};
      OP_XOR:  result_o = a_i ^ b_i;
      OP_SRL:  result_o = a_i >> shamt;
      OP_SRA:  result_o = $unsigned($signed(a_i) >>> shamt);
      OP_OR:   result_o = a_i | b_i;
      OP_AND:  result_o = a_i & b_i;
      default: result_o = a_i + b_i;
    endcase
  end

  // Branch condition
  assign equal         = (rs1_i == rs2_i);
  assign less_signed   = $signed(rs1_i) < $signed(rs2_i);
  assign less_unsigned = rs1_i < rs2_i;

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
