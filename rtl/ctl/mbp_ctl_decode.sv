// ============================================================================
// mbp_ctl_decode.sv  RV32IM, Zicsr and vector instruction decoder
// ============================================================================

module mbp_ctl_decode
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input  logic     [XLEN-1:0] instr_i,
    input  logic                alu_present_i,
    input  logic                mac_present_i,
    input  logic                cgen_present_i,
    input  logic                bfly_present_i,
    output decoded_t            decoded_o
);

  logic [     6:0] opcode;
  logic [     2:0] funct3;
  logic [     6:0] funct7;
  logic [     4:0] rd;
  logic [     4:0] rs1;
  logic [     4:0] rs2;

  logic [XLEN-1:0] imm_i;
  logic [XLEN-1:0] imm_s;
  logic [XLEN-1:0] imm_b;
  logic [XLEN-1:0] imm_u;
  logic [XLEN-1:0] imm_j;

  logic [     1:0] load_mode;
  logic [     1:0] code_source;
  logic            vec_illegal;
  logic            csr_writes;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct7 = instr_i[31:25];
  assign rd = instr_i[11:7];
  assign rs1 = instr_i[19:15];
  assign rs2 = instr_i[24:20];

  assign imm_i = {{20{instr_i[31]}}, instr_i[31:20]};
  assign imm_s = {{20{instr_i[31]}}, instr_i[31:25], instr_i[11:7]};
  assign imm_b = {{19{instr_i[31]}}, instr_i[31], instr_i[7], instr_i[30:25], instr_i[11:8], 1'b0};
  assign imm_u = {instr_i[31:12], 12'd0};
  assign imm_j = {
    {11{instr_i[31]}}, instr_i[31], instr_i[19:12], instr_i[20], instr_i[30:21], 1'b0
  };

  // ==========================================================================
  // Vector instruction checks known from the encoding
  // ==========================================================================
  assign load_mode = rd[VMOD_LOAD_LSB+:2];
  assign code_source = rd[VMOD_CSRC_LSB+:2];

  always_comb begin
    vec_illegal = 1'b0;

    if (opcode == OPC_CUSTOM0) begin
      if (!alu_present_i) begin
        vec_illegal = 1'b1;
      end else if (funct3 == VCLASS_CFG) begin
        vec_illegal = (rd != 5'd0) || (rs2 != 5'd0) || (funct7 > 7'(VCFG_CTXBASE));
      end else if (funct3 == VCLASS_OP) begin
        unique case (funct7)
          7'(ALU_CORR): vec_illegal = (load_mode == LOAD_OPND);
          7'(ALU_DESCR), 7'(ALU_THR): vec_illegal = (load_mode != LOAD_ONE);
          7'(ALU_ADD), 7'(ALU_SUB), 7'(ALU_MAX), 7'(ALU_MIN):
          vec_illegal = (load_mode != LOAD_OPND);
          default: vec_illegal = 1'b1;
        endcase
        if (code_source != CSRC_INSTR) begin
          if (!cgen_present_i || !(funct7 == 7'(ALU_CORR) || funct7 == 7'(ALU_DESCR))) begin
            vec_illegal = 1'b1;
          end
        end
      end else begin
        vec_illegal = 1'b1;
      end
    end else begin
      if (!mac_present_i) begin
        vec_illegal = 1'b1;
      end else if (funct3 == VCLASS_CFG) begin
        vec_illegal = (rd != 5'd0) || (rs2 != 5'd0) ||
            ((funct7 > 7'(VCFG_POST)) && (funct7 != 7'(VCFG_DEMAP_SCALE)) &&
             (funct7 != 7'(VCFG_DEMAP_WEIGHT)));
      end else if (funct3 == VCLASS_OP) begin
        vec_illegal = (funct7 > 7'(MAC_BFLY4)) ||
            ((funct7 == 7'(MAC_BFLY) || funct7 == 7'(MAC_BFLY4)) && !bfly_present_i) ||
            (rd[4:2] != 3'd0);
        // DEMAP lies past the unused operation 7
        if (funct7 == 7'(MAC_DEMAP)) vec_illegal = (rd[4:2] != 3'd0);
      end else begin
        vec_illegal = 1'b1;
      end
    end
  end

  // CSRRS and CSRRC with x0 or a zero immediate only read
  assign csr_writes = (funct3[1:0] == 2'b01) || (rs1 != 5'd0);

  // ==========================================================================
  // Main decode
  // ==========================================================================
  always_comb begin
    decoded_o        = '0;
    decoded_o.rd     = rd;
    decoded_o.rs1    = rs1;
    decoded_o.rs2    = rs2;
    decoded_o.funct3 = funct3;
    decoded_o.imm    = imm_i;
    decoded_o.opa    = OPA_RS1;
    decoded_o.op     = OP_ADD;
    decoded_o.res    = RES_ALU;

    unique case (opcode)
      OPC_LUI: begin
        decoded_o.writes_rd = 1'b1;
        decoded_o.opa       = OPA_ZERO;
        decoded_o.opb_imm   = 1'b1;
        decoded_o.imm       = imm_u;
      end

      OPC_AUIPC: begin
        decoded_o.writes_rd = 1'b1;
        decoded_o.opa       = OPA_PC;
        decoded_o.opb_imm   = 1'b1;
        decoded_o.imm       = imm_u;
      end

      OPC_JAL: begin
        decoded_o.writes_rd = 1'b1;
        decoded_o.is_jal    = 1'b1;
        decoded_o.res       = RES_LINK;
        decoded_o.imm       = imm_j;
      end

      OPC_JALR: begin
        decoded_o.illegal   = (funct3 != 3'd0);
        decoded_o.uses_rs1  = 1'b1;
        decoded_o.writes_rd = 1'b1;
        decoded_o.is_jalr   = 1'b1;
        decoded_o.res       = RES_LINK;
      end

      OPC_BRANCH: begin
        decoded_o.illegal   = (funct3 == 3'b010) || (funct3 == 3'b011);
        decoded_o.uses_rs1  = 1'b1;
        decoded_o.uses_rs2  = 1'b1;
        decoded_o.is_branch = 1'b1;
        decoded_o.imm       = imm_b;
      end

      OPC_LOAD: begin
        decoded_o.illegal   = (funct3 == 3'b011) || (funct3[2:1] == 2'b11);
        decoded_o.uses_rs1  = 1'b1;
        decoded_o.writes_rd = 1'b1;
        decoded_o.is_load   = 1'b1;
      end

      OPC_STORE: begin
        decoded_o.illegal  = (funct3 > 3'b010);
        decoded_o.uses_rs1 = 1'b1;
        decoded_o.uses_rs2 = 1'b1;
        decoded_o.is_store = 1'b1;
        decoded_o.imm      = imm_s;
      end

      OPC_OP_IMM: begin
        decoded_o.uses_rs1  = 1'b1;
        decoded_o.writes_rd = 1'b1;
        decoded_o.opb_imm   = 1'b1;
        unique case (funct3)
          3'b000: decoded_o.op = OP_ADD;
          3'b010: decoded_o.op = OP_SLT;
          3'b011: decoded_o.op = OP_SLTU;
          3'b100: decoded_o.op = OP_XOR;
          3'b110: decoded_o.op = OP_OR;
          3'b111: decoded_o.op = OP_AND;
          3'b001: begin
            decoded_o.op      = OP_SLL;
            decoded_o.illegal = (funct7 != 7'd0);
          end
          default: begin
            decoded_o.op      = funct7[5] ? OP_SRA : OP_SRL;
            decoded_o.illegal = (funct7 != 7'd0) && (funct7 != 7'b0100000);
          end
        endcase
      end

      OPC_OP: begin
        decoded_o.uses_rs1  = 1'b1;
        decoded_o.uses_rs2  = 1'b1;
        decoded_o.writes_rd = 1'b1;
        if (funct7 == 7'b0000001) begin
          decoded_o.is_mul = !funct3[2];
          decoded_o.is_div = funct3[2];
          decoded_o.res    = RES_DIV;
        end else begin
          unique case (funct3)
            3'b000:  decoded_o.op = funct7[5] ? OP_SUB : OP_ADD;
            3'b001:  decoded_o.op = OP_SLL;
            3'b010:  decoded_o.op = OP_SLT;
            3'b011:  decoded_o.op = OP_SLTU;
            3'b100:  decoded_o.op = OP_XOR;
            3'b101:  decoded_o.op = funct7[5] ? OP_SRA : OP_SRL;
            3'b110:  decoded_o.op = OP_OR;
            default: decoded_o.op = OP_AND;
          endcase
          decoded_o.illegal = !((funct7 == 7'd0) ||
                            (funct7 == 7'b0100000 && (funct3 == 3'b000 || funct3 == 3'b101)));
        end
      end

      OPC_MISC_MEM: begin
        decoded_o.illegal = (funct3 != 3'b000);
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          decoded_o.is_ecall = (instr_i == INSN_ECALL);
          decoded_o.is_ebreak = (instr_i == INSN_EBREAK);
          decoded_o.is_mret = (instr_i == INSN_MRET);
          decoded_o.is_wfi = (instr_i == INSN_WFI);
          decoded_o.illegal   = !(decoded_o.is_ecall || decoded_o.is_ebreak || decoded_o.is_mret || decoded_o.is_wfi);
        end else begin
          decoded_o.is_csr = 1'b1;
          decoded_o.csr_write = csr_writes;
          decoded_o.uses_rs1 = !funct3[2];
          decoded_o.writes_rd = 1'b1;
          decoded_o.res = RES_CSR;
          decoded_o.illegal = (funct3 == 3'b100) || !csr_known(instr_i[31:20]) ||
              (csr_writes && csr_read_only(instr_i[31:20]));
        end
      end

      OPC_CUSTOM0, OPC_CUSTOM1: begin
        decoded_o.is_vec = 1'b1;
        decoded_o.vec_mac = (opcode == OPC_CUSTOM1);
        decoded_o.vec_cfg = (funct3 == VCLASS_CFG);
        decoded_o.vec_uses_shift = (opcode == OPC_CUSTOM1) && (funct3 == VCLASS_OP) &&
            (funct7 == 7'(MAC_CMAC) || funct7 == 7'(MAC_MAG2));
        decoded_o.uses_rs1 = 1'b1;
        decoded_o.uses_rs2 = 1'b1;
        decoded_o.illegal = vec_illegal;
      end

      default: decoded_o.illegal = 1'b1;
    endcase

    // An illegal instruction has no effect besides its trap
    if (decoded_o.illegal) begin
      decoded_o.uses_rs1  = 1'b0;
      decoded_o.uses_rs2  = 1'b0;
      decoded_o.writes_rd = 1'b0;
      decoded_o.is_load   = 1'b0;
      decoded_o.is_store  = 1'b0;
      decoded_o.is_mul    = 1'b0;
      decoded_o.is_div    = 1'b0;
      decoded_o.is_csr    = 1'b0;
      decoded_o.is_branch = 1'b0;
      decoded_o.is_jal    = 1'b0;
      decoded_o.is_jalr   = 1'b0;
      decoded_o.is_mret   = 1'b0;
      decoded_o.is_wfi    = 1'b0;
      decoded_o.is_vec    = 1'b0;
    end

    if (rd == 5'd0) begin
      decoded_o.writes_rd = 1'b0;
    end
  end

endmodule
