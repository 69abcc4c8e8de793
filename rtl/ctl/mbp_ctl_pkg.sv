// ============================================================================
// mbp_ctl_pkg.sv  Controller pipeline types and CSR map
// ============================================================================

package mbp_ctl_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Pipeline constants
  // ==========================================================================
  localparam int unsigned ITCM_WORDS = ITCM_BYTES / 4;
  localparam int unsigned ITCM_WAW = $clog2(ITCM_WORDS);
  localparam int unsigned DTCM_WORDS = DTCM_BYTES / 4;
  localparam int unsigned DTCM_WAW = $clog2(DTCM_WORDS);
  localparam int unsigned LOOP_PC_W = ITCM_AW - 2;
  localparam int unsigned DIV_CYCLES = 34;
  localparam int unsigned DIV_COUNT_W = 6;

  localparam logic [XLEN-1:0] MSTATUS_MPP = 32'h0000_1800;
  localparam int unsigned MSTATUS_MIE = 3;
  localparam int unsigned MSTATUS_MPIE = 7;
  localparam logic [XLEN-1:0] MIE_MASK = 32'h0003_0800;

  localparam logic [XLEN-1:0] INSN_ECALL = 32'h0000_0073;
  localparam logic [XLEN-1:0] INSN_EBREAK = 32'h0010_0073;
  localparam logic [XLEN-1:0] INSN_MRET = 32'h3020_0073;
  localparam logic [XLEN-1:0] INSN_WFI = 32'h1050_0073;

  // ==========================================================================
  // Execute operations
  // ==========================================================================
  typedef enum logic [3:0] {
    OP_ADD  = 4'd0,
    OP_SUB  = 4'd1,
    OP_SLL  = 4'd2,
    OP_SLT  = 4'd3,
    OP_SLTU = 4'd4,
    OP_XOR  = 4'd5,
    OP_SRL  = 4'd6,
    OP_SRA  = 4'd7,
    OP_OR   = 4'd8,
    OP_AND  = 4'd9
  } ex_op_e;

  localparam int unsigned SHAMT_W = 5;

  function automatic logic is_shift(input ex_op_e op);
    is_shift = (op == OP_SLL) || (op == OP_SRL) || (op == OP_SRA);
  endfunction

  typedef enum logic [1:0] {
    OPA_RS1  = 2'd0,
    OPA_PC   = 2'd1,
    OPA_ZERO = 2'd2
  } opa_sel_e;

  typedef enum logic [1:0] {
    RES_ALU  = 2'd0,
    RES_LINK = 2'd1,
    RES_CSR  = 2'd2,
    RES_DIV  = 2'd3
  } res_sel_e;

  typedef enum logic [1:0] {
    SIZE_BYTE = 2'd0,
    SIZE_HALF = 2'd1,
    SIZE_WORD = 2'd2
  } mem_size_e;

  // Decoded instruction, ID to EX
  typedef struct packed {
    logic            illegal;
    logic            uses_rs1;
    logic            uses_rs2;
    logic            writes_rd;
    logic [4:0]      rd;
    logic [4:0]      rs1;
    logic [4:0]      rs2;
    logic [XLEN-1:0] imm;
    opa_sel_e        opa;
    logic            opb_imm;
    ex_op_e          op;
    res_sel_e        res;
    logic [2:0]      funct3;
    logic            is_branch;
    logic            is_jal;
    logic            is_jalr;
    logic            is_load;
    logic            is_store;
    logic            is_mul;
    logic            is_div;
    logic            is_csr;
    logic            csr_write;
    logic            is_ecall;
    logic            is_ebreak;
    logic            is_mret;
    logic            is_wfi;
    logic            is_vec;
    logic            vec_mac;
    logic            vec_cfg;
    logic            vec_uses_shift;
  } decoded_t;

  // ==========================================================================
  // CSR map
  // ==========================================================================
  function automatic logic csr_known(input logic [11:0] number);
    unique case (number)
      CSR_MSTATUS, CSR_MISA, CSR_MIE, CSR_MTVEC, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL,
      CSR_MIP, CSR_MCYCLE, CSR_MINSTRET, CSR_MCYCLEH, CSR_MINSTRETH, CSR_MVENDORID, CSR_MARCHID,
      CSR_MIMPID, CSR_MHARTID, CSR_LP0_START, CSR_LP0_END, CSR_LP0_COUNT, CSR_LP1_START,
      CSR_LP1_END, CSR_LP1_COUNT:
      csr_known = 1'b1;
      default: csr_known = 1'b0;
    endcase
  endfunction

  function automatic logic csr_read_only(input logic [11:0] number);
    unique case (number)
      CSR_MISA, CSR_MIP, CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID: csr_read_only = 1'b1;
      default: csr_read_only = 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Operand forward sources, one-hot
  // ==========================================================================
  localparam int unsigned FWD_W = 4;
  localparam int unsigned FWD_NONE = 0;
  localparam int unsigned FWD_MEM = 1;
  localparam int unsigned FWD_RESULT = 2;
  localparam int unsigned FWD_LOAD = 3;

  // ==========================================================================
  // Adders
  // ==========================================================================
  localparam int unsigned ADD_W = 64;

  // Kogge-Stone sum of a, b and a carry-in, with the carry-out in bit 64.
  // Synthesis builds a plain + as a ripple chain of about 60 ps a bit at the
  // slow corner, so every adder on a cycle path is written out here.
  // Narrower adds pass zero-extended operands and the unused top folds away.
  function automatic logic [ADD_W:0] prefix_add(input logic [ADD_W-1:0] a,
                                                input logic [ADD_W-1:0] b, input logic carry_in);
    logic [ADD_W-1:0] propagate;
    logic [ADD_W-1:0] group_gen;
    logic [ADD_W-1:0] group_prop;
    logic [ADD_W-1:0] gen_prev;
    logic [ADD_W-1:0] prop_prev;

    propagate    = a ^ b;
    group_gen    = a & b;
    group_prop   = propagate;
    group_gen[0] = group_gen[0] | (propagate[0] & carry_in);

    for (int span = 1; span < ADD_W; span = span * 2) begin
      gen_prev  = group_gen;
      prop_prev = group_prop;
      for (int i = span; i < ADD_W; i++) begin
        group_gen[i]  = gen_prev[i] | (prop_prev[i] & gen_prev[i-span]);
        group_prop[i] = prop_prev[i] & prop_prev[i-span];
      end
    end

    return {group_gen[ADD_W-1], propagate ^ {group_gen[ADD_W-2:0], carry_in}};
  endfunction

endpackage
