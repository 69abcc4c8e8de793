// ============================================================================
// mbp_ctl.sv  RV32IM controller, five-stage pipeline
// ============================================================================

module mbp_ctl
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hard_rst_ni,
    input logic core_in_reset_i,

    // Build options
    input logic alu_present_i,
    input logic mac_present_i,
    input logic cgen_present_i,
    input logic bfly_present_i,

    // Units
    mbp_regbus_if.master regbus,
    mbp_vq_if.ctl        alu_vq,
    mbp_vq_if.ctl        mac_vq,
    mbp_job_if.ctl       job,

    // Host TCM port
    input  logic            host_tcm_req_i,
    input  logic            host_tcm_we_i,
    input  logic [    16:0] host_tcm_addr_i,
    input  logic [XLEN-1:0] host_tcm_wdata_i,
    input  logic [     3:0] host_tcm_wstrb_i,
    output logic [XLEN-1:0] host_tcm_rdata_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Fetch
  logic                                      boot_q;
  logic                                      redirect;
  logic                                      early_redirect;
  logic     [       XLEN-1:0]                early_redirect_pc;
  logic     [       XLEN-1:0]                start_pc;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [       XLEN-1:0]                redirect_pc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      itcm_req;
  logic     [   ITCM_WAW-1:0]                itcm_addr;
  logic     [       XLEN-1:0]                itcm_rdata;
  logic                                      if_valid;
  logic     [       XLEN-1:0]                if_pc;
  logic                                      if_fault;
  logic     [NUM_HWLOOPS-1:0]                if_loop_step;

  logic     [NUM_HWLOOPS-1:0][LOOP_PC_W-1:0] loop_start;
  logic     [NUM_HWLOOPS-1:0][LOOP_PC_W-1:0] loop_end;
  logic     [NUM_HWLOOPS-1:0][     XLEN-1:0] loop_count;
  logic     [NUM_HWLOOPS-1:0]                loop_step;

  // Decode
  logic                                      id_valid_q;
  logic     [       XLEN-1:0]                id_pc_q;
  logic     [       XLEN-1:0]                id_instr_q;
  logic                                      id_fault_q;
  logic     [NUM_HWLOOPS-1:0]                id_loop_step_q;
  decoded_t                                  id_fields;
  decoded_t                                  id_decoded;
  logic     [       XLEN-1:0]                id_rs1;
  logic     [       XLEN-1:0]                id_rs2;
  logic                                      id_jump;
  logic                                      ex_late;
  logic                                      mem_load;
  logic                                      mem_late;
  logic                                      load_use;
  logic                                      id_hold;

  // Execute
  logic                                      ex_valid_q;
  logic     [       XLEN-1:0]                ex_pc_q;
  logic     [       XLEN-1:0]                ex_instr_q;
  logic                                      ex_fault_q;
  logic     [NUM_HWLOOPS-1:0]                ex_loop_step_q;
  // The source-use flags are spent in ID
  /* verilator lint_off UNUSEDSIGNAL */
  decoded_t                                  ex_decoded_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [       XLEN-1:0]                ex_rs1_q;
  logic     [       XLEN-1:0]                ex_rs2_q;
  logic     [       XLEN-1:0]                ex_target_q;
  logic     [       XLEN-1:0]                ex_link_q;

  logic     [            1:0][          4:0] src_next;
  logic     [            1:0]                mem_hit;
  logic     [            1:0]                wb_hit;
  logic     [            1:0][    FWD_W-1:0] fwd_q;
  logic     [            1:0][    FWD_W-1:0] fwd_mul_q;
  logic                                      mul_next;
  logic     [            1:0][     XLEN-1:0] mul_operand;
  logic                                      shift_next;
  logic     [            1:0][    FWD_W-1:0] fwd_shift_q;
  logic     [       XLEN-1:0]                shift_value;
  logic     [    SHAMT_W-1:0]                shift_rs2;
  logic     [    SHAMT_W-1:0]                shift_amount;
  logic     [            1:0][     XLEN-1:0] ex_operand;
  logic     [            1:0][     XLEN-1:0] operand;
  logic     [            1:0][     XLEN-1:0] jump_operand;
  logic     [       XLEN-1:0]                rs1_value;
  logic     [       XLEN-1:0]                rs2_value;
  logic     [       XLEN-1:0]                alu_a;
  logic     [       XLEN-1:0]                alu_b;
  logic     [       XLEN-1:0]                alu_result;
  logic                                      branch_taken;
  logic     [       XLEN-1:0]                ex_addr;
  logic     [       XLEN-1:0]                jalr_sum;
  logic     [       XLEN-1:0]                jump_target;
  logic                                      jump;
  logic     [       XLEN-1:0]                ex_result;

  logic                                      lsu_misaligned;
  logic                                      lsu_fault;
  logic                                      lsu_dtcm;
  logic                                      lsu_regs;
  logic     [            3:0]                lsu_strobe;
  logic     [       XLEN-1:0]                lsu_wdata;

  logic                                      vq_full;
  logic                                      vq_faulted;
  logic                                      vec_length_bad;
  logic                                      vec_shift_bad;
  logic                                      vec_illegal;
  logic                                      vec_push;
  logic                                      vec_wait;
  vinstr_t                                   vec_instr;

  logic                                      div_start;
  logic                                      div_busy;
  logic                                      div_last;
  logic     [       XLEN-1:0]                div_result;

  logic                                      ex_exception;
  logic     [            4:0]                ex_cause;
  logic     [       XLEN-1:0]                ex_tval;
  logic                                      irq_due;
  logic     [       XLEN-1:0]                irq_cause;
  logic                                      irq_take;
  logic                                      ex_request;
  logic                                      jump_request;
  logic                                      wfi_request;
  logic                                      ex_hold;
  logic                                      ex_leave;
  logic                                      ex_ok_early;
  logic                                      ex_ok;
  logic                                      ex_redirect;
  logic     [       XLEN-1:0]                ex_redirect_pc;
  logic                                      wfi_enter;

  // CSR
  logic     [       XLEN-1:0]                csr_rdata;
  logic                                      csr_we;
  logic     [       XLEN-1:0]                csr_wdata;
  logic     [       XLEN-1:0]                csr_operand;
  logic     [       XLEN-1:0]                mtvec;
  logic     [       XLEN-1:0]                mepc;

  // Memory
  logic                                      mem_valid_q;
  logic                                      regs_req_q;
  logic     [       XLEN-1:0]                mem_pc_q;
  logic     [       XLEN-1:0]                mem_instr_q;
  logic     [            4:0]                mem_rd_q;
  logic                                      mem_we_q;
  logic     [       XLEN-1:0]                mem_result_q;
  logic                                      mem_load_q;
  logic                                      mem_store_q;
  logic                                      mem_mul_q;
  logic                                      mem_dtcm_q;
  logic                                      mem_regs_q;
  logic     [            2:0]                mem_funct3_q;
  logic     [       XLEN-1:0]                mem_addr_q;
  logic     [       XLEN-1:0]                mem_wdata_q;
  logic     [            3:0]                mem_strobe_q;
  logic                                      mem_exception_q;
  logic     [       XLEN-1:0]                mem_cause_q;
  logic     [       XLEN-1:0]                mem_tval_q;
  logic     [NUM_HWLOOPS-1:0]                mem_loop_step_q;

  logic                                      regs_err;
  logic                                      mem_alu_push_q;
  logic                                      mem_mac_push_q;
  logic                                      push_dropped;
  logic                                      mem_trap;
  logic     [       XLEN-1:0]                trap_cause;
  logic     [       XLEN-1:0]                trap_tval;
  logic                                      mem_retire;
  logic     [       XLEN-1:0]                mul_product;
  logic     [       XLEN-1:0]                dtcm_rdata;

  // Writeback
  logic                                      wb_valid_q;
  // Read by the bound commit trace only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [       XLEN-1:0]                wb_pc_q;
  logic     [       XLEN-1:0]                wb_instr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [            4:0]                wb_rd_q;
  logic                                      wb_we_q;
  logic     [       XLEN-1:0]                wb_result_q;
  logic                                      wb_load_q;
  logic                                      wb_regs_load_q;
  logic     [       XLEN-1:0]                wb_load_data;
  logic     [       XLEN-1:0]                wb_data;

  // Wait and jobs
  logic                                      wait_q;
  logic                                      in_job_q;
  logic     [       XLEN-1:0]                wake_pc_q;
  logic                                      job_take;
  logic                                      irq_wake;
  logic                                      irq_pending;
  logic                                      irq_resume;
  logic                                      resume_q;
  logic     [       XLEN-1:0]                resume_pc;

  // ==========================================================================
  // Fetch
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boot_q <= 1'b1;
    end else begin
      boot_q <= 1'b0;
    end
  end

  assign resume_pc = resume_q ? wake_pc_q : '0;
  assign start_pc = job_take ? {{(XLEN - ITCM_AW) {1'b0}}, job.entry[ITCM_AW-1:2], 2'b00} : resume_pc;
  assign early_redirect_pc = ex_redirect ? ex_redirect_pc : start_pc;

  assign early_redirect = ex_redirect || job_take || boot_q || resume_q;
  assign redirect = mem_trap || early_redirect;
  assign redirect_pc = mem_trap ? mtvec : early_redirect_pc;

  // Fetch puts the trap in MEM ahead of everything else, so the jump and WFI
  // requests that it sees leave the trap out
  mbp_ctl_fetch u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .jump_i         (jump_request),
      .jump_pc_i      (ex_redirect_pc),
      .trap_i         (mem_trap),
      .trap_pc_i      (mtvec),
      .redirect_i     (job_take || boot_q || resume_q),
      .redirect_pc_i  (start_pc),
      .stall_i        (id_hold),
      .flush_i        (wfi_request),
      .itcm_req_o     (itcm_req),
      .itcm_addr_o    (itcm_addr),
      .if_valid_o     (if_valid),
      .if_pc_o        (if_pc),
      .if_fault_o     (if_fault),
      .if_loop_step_o (if_loop_step),
      .csr_we_i       (csr_we),
      .csr_addr_i     (ex_instr_q[31:20]),
      .csr_wdata_i    (csr_wdata),
      .count_step_i   (loop_step),
      .count_restore_i(mem_loop_step_q),
      .loop_start_o   (loop_start),
      .loop_end_o     (loop_end),
      .loop_count_o   (loop_count)
  );

  // ==========================================================================
  // IF to ID
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      id_valid_q <= 1'b0;
    end else if (redirect || wfi_enter) begin
      id_valid_q <= 1'b0;
    end else if (!id_hold) begin
      id_valid_q <= if_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!id_hold) begin
      id_pc_q        <= if_pc;
      id_instr_q     <= itcm_rdata;
      id_fault_q     <= if_fault;
      id_loop_step_q <= if_loop_step;
    end
  end

  // ==========================================================================
  // Decode
  // ==========================================================================
  mbp_ctl_decode u_decode (
      .instr_i       (id_instr_q),
      .alu_present_i (alu_present_i),
      .mac_present_i (mac_present_i),
      .cgen_present_i(cgen_present_i),
      .bfly_present_i(bfly_present_i),
      .decoded_o     (id_fields)
  );

  // A fetch fault carries no instruction
  always_comb begin
    id_decoded = id_fields;
    if (id_fault_q) begin
      id_decoded = '0;
    end
  end

  mbp_ctl_regfile u_regfile (
      .clk_i    (clk_i),
      .raddr_a_i(id_decoded.rs1),
      .rdata_a_o(id_rs1),
      .raddr_b_i(id_decoded.rs2),
      .rdata_b_o(id_rs2),
      .we_i     (wb_valid_q && wb_we_q),
      .waddr_i  (wb_rd_q),
      .wdata_i  (wb_data)
  );

  // Load and multiply results reach EX one cycle late. Register-bus data
  // reaches EX only through the register file, so a register load also
  // holds its user while in MEM, unless the instruction in EX writes the
  // same register. A branch or JALR waits for a DTCM load in MEM in the
  // same way. It then reads the load through the register file, because
  // DTCM data forwarded into the compare and the next fetch address does
  // not fit in one cycle.
  assign id_jump = id_decoded.is_branch || id_decoded.is_jalr;
  assign ex_late = ex_valid_q && (ex_decoded_q.is_load || ex_decoded_q.is_mul) && ex_decoded_q.writes_rd;
  assign mem_load = mem_valid_q && mem_load_q && mem_we_q &&
      !(ex_valid_q && ex_decoded_q.writes_rd && ex_decoded_q.rd == mem_rd_q);
  assign mem_late = mem_load && (mem_regs_q || id_jump);

  assign load_use = id_valid_q &&
      ((ex_late && ((id_decoded.uses_rs1 && id_decoded.rs1 == ex_decoded_q.rd) ||
                    (id_decoded.uses_rs2 && id_decoded.rs2 == ex_decoded_q.rd))) ||
       (mem_late && ((id_decoded.uses_rs1 && id_decoded.rs1 == mem_rd_q) ||
                     (id_decoded.uses_rs2 && id_decoded.rs2 == mem_rd_q))));

  // The holds leave out the trap in MEM, which the valid bits take first.
  // Every other register that they enable is reloaded before its next use.
  assign id_hold = id_valid_q && (ex_hold || load_use);

  // ==========================================================================
  // ID to EX
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ex_valid_q <= 1'b0;
    end else if (mem_trap || ex_redirect || wfi_enter) begin
      ex_valid_q <= 1'b0;
    end else if (!ex_hold) begin
      ex_valid_q <= id_valid_q && !load_use;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex_hold) begin
      ex_rs1_q <= rs1_value;
      ex_rs2_q <= rs2_value;
    end else begin
      ex_pc_q        <= id_pc_q;
      ex_instr_q     <= id_instr_q;
      ex_fault_q     <= id_fault_q;
      ex_loop_step_q <= id_loop_step_q;
      ex_decoded_q   <= id_decoded;
      ex_rs1_q       <= id_rs1;
      ex_rs2_q       <= id_rs2;
      ex_target_q    <= id_pc_q + id_decoded.imm;
      ex_link_q      <= id_pc_q + XLEN'(4);
    end
  end

  // ==========================================================================
  // Execute: operands and ALU
  // ==========================================================================
  // Forward selects for the instruction in EX next cycle, from the stages
  // as they will be then. DTCM load data comes straight off the macros in
  // WB, so it enters the operands at the last AND-OR level. Register-bus
  // data is never forwarded. It reaches EX through the register file.
  assign src_next[0] = ex_hold ? ex_decoded_q.rs1 : id_decoded.rs1;
  assign src_next[1] = ex_hold ? ex_decoded_q.rs2 : id_decoded.rs2;

  assign ex_operand[0] = ex_rs1_q;
  assign ex_operand[1] = ex_rs2_q;

  // The multiplier has its own copy of the selects, loaded only for a
  // multiply, so that its partial products do not load the ALU operands
  assign mul_next = ex_hold ? ex_decoded_q.is_mul : id_decoded.is_mul;

  // The shifter has one as well, because its stages would otherwise put
  // some 30 loads on every operand bit that a DTCM load forwards into
  assign shift_next = ex_hold ? is_shift(ex_decoded_q.op) : is_shift(id_decoded.op);

  for (genvar s = 0; s < 2; s++) begin : g_forward
    logic [FWD_W-1:0] pick;

    assign mem_hit[s] = ex_ok && !irq_wake && ex_decoded_q.writes_rd && ex_decoded_q.rd == src_next[s];
    assign wb_hit[s] = mem_retire && mem_we_q && mem_rd_q == src_next[s];

    assign pick[FWD_NONE] = !mem_hit[s] && !wb_hit[s];
    assign pick[FWD_MEM] = mem_hit[s];
    assign pick[FWD_RESULT] = !mem_hit[s] && wb_hit[s] && !mem_load_q;
    assign pick[FWD_LOAD] = !mem_hit[s] && wb_hit[s] && mem_load_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fwd_q[s]       <= FWD_W'(1) << FWD_NONE;
        fwd_mul_q[s]   <= FWD_W'(1) << FWD_NONE;
        fwd_shift_q[s] <= FWD_W'(1) << FWD_NONE;
      end else begin
        fwd_q[s] <= pick;
        if (mul_next) begin
          fwd_mul_q[s] <= pick;
        end
        if (shift_next) begin
          fwd_shift_q[s] <= pick;
        end
      end
    end

    // Branches and JALR never take the load input
    assign jump_operand[s] = ({XLEN{fwd_q[s][FWD_NONE]}} & ex_operand[s]) |
        ({XLEN{fwd_q[s][FWD_MEM]}} & mem_result_q) | ({XLEN{fwd_q[s][FWD_RESULT]}} & wb_result_q);
    assign operand[s] = jump_operand[s] | ({XLEN{fwd_q[s][FWD_LOAD]}} & wb_load_data);
    assign mul_operand[s] = ({XLEN{fwd_mul_q[s][FWD_NONE]}} & ex_operand[s]) |
        ({XLEN{fwd_mul_q[s][FWD_MEM]}} & mem_result_q) |
        ({XLEN{fwd_mul_q[s][FWD_RESULT]}} & wb_result_q) |
        ({XLEN{fwd_mul_q[s][FWD_LOAD]}} & wb_load_data);
  end

  assign rs1_value = operand[0];
  assign rs2_value = operand[1];

  assign shift_value = ({XLEN{fwd_shift_q[0][FWD_NONE]}} & ex_operand[0]) |
      ({XLEN{fwd_shift_q[0][FWD_MEM]}} & mem_result_q) |
      ({XLEN{fwd_shift_q[0][FWD_RESULT]}} & wb_result_q) |
      ({XLEN{fwd_shift_q[0][FWD_LOAD]}} & wb_load_data);
  assign shift_rs2 = ({SHAMT_W{fwd_shift_q[1][FWD_NONE]}} & ex_operand[1][SHAMT_W-1:0]) |
      ({SHAMT_W{fwd_shift_q[1][FWD_MEM]}} & mem_result_q[SHAMT_W-1:0]) |
      ({SHAMT_W{fwd_shift_q[1][FWD_RESULT]}} & wb_result_q[SHAMT_W-1:0]) |
      ({SHAMT_W{fwd_shift_q[1][FWD_LOAD]}} & wb_load_data[SHAMT_W-1:0]);
  assign shift_amount = ex_decoded_q.opb_imm ? ex_decoded_q.imm[SHAMT_W-1:0] : shift_rs2;

  always_comb begin
    unique case (ex_decoded_q.opa)
      OPA_PC:   alu_a = ex_pc_q;
      OPA_ZERO: alu_a = '0;
      default:  alu_a = rs1_value;
    endcase
  end

  assign alu_b = ex_decoded_q.opb_imm ? ex_decoded_q.imm : rs2_value;

  mbp_ctl_alu u_alu (
      .op_i           (ex_decoded_q.op),
      .a_i            (alu_a),
      .b_i            (alu_b),
      .result_o       (alu_result),
      .shift_value_i  (shift_value),
      .shift_amount_i (shift_amount),
      .branch_funct3_i(ex_decoded_q.funct3),
      .rs1_i          (jump_operand[0]),
      .rs2_i          (jump_operand[1]),
      .branch_taken_o (branch_taken)
  );

  assign ex_addr = XLEN'(prefix_add(ADD_W'(rs1_value), ADD_W'(ex_decoded_q.imm), 1'b0));

  // JALR target, from an adder of its own off the jump operand
  assign jalr_sum = XLEN'(prefix_add(ADD_W'(jump_operand[0]), ADD_W'(ex_decoded_q.imm), 1'b0));
  assign jump_target = ex_decoded_q.is_jalr ? (jalr_sum & ~XLEN'(1)) : ex_target_q;
  assign jump        = ex_decoded_q.is_jal || ex_decoded_q.is_jalr || (ex_decoded_q.is_branch && branch_taken);

  // ==========================================================================
  // Execute: multiply and divide
  // ==========================================================================
  // The product is read only by a multiply that leaves EX in the same cycle,
  // so the first stage takes every multiply in EX and the trap, hold and
  // address checks stay off its enables.
  mbp_ctl_mul u_mul (
      .clk_i    (clk_i),
      .advance_i(ex_valid_q && ex_decoded_q.is_mul),
      .kind_i   (ex_decoded_q.funct3[1:0]),
      .a_i      (mul_operand[0]),
      .b_i      (mul_operand[1]),
      .product_o(mul_product)
  );

  assign div_start = ex_valid_q && ex_decoded_q.is_div && !div_busy && !mem_trap;

  mbp_ctl_div u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (div_start),
      .kind_i  (ex_decoded_q.funct3[1:0]),
      .a_i     (rs1_value),
      .b_i     (rs2_value),
      .busy_o  (div_busy),
      .last_o  (div_last),
      .result_o(div_result)
  );

  // ==========================================================================
  // Execute: loads and stores
  // ==========================================================================
  mbp_ctl_lsu u_lsu (
      .load_i         (ex_decoded_q.is_load),
      .store_i        (ex_decoded_q.is_store),
      .size_i         (ex_decoded_q.funct3[1:0]),
      .addr_i         (ex_addr),
      .store_data_i   (rs2_value),
      .misaligned_o   (lsu_misaligned),
      .fault_o        (lsu_fault),
      .dtcm_o         (lsu_dtcm),
      .regs_o         (lsu_regs),
      .strobe_o       (lsu_strobe),
      .wdata_o        (lsu_wdata),
      .clk_i          (clk_i),
      .mem_load_i     (mem_load_q),
      .mem_regs_i     (mem_regs_q),
      .mem_funct3_i   (mem_funct3_q),
      .mem_offset_i   (mem_addr_q[1:0]),
      .wb_dtcm_rdata_i(dtcm_rdata),
      .wb_load_data_o (wb_load_data)
  );

  // ==========================================================================
  // Execute: vector issue
  // ==========================================================================
  assign vq_full = ex_decoded_q.vec_mac ? mac_vq.full : alu_vq.full;
  assign vq_faulted = ex_decoded_q.vec_mac ? mac_vq.faulted : alu_vq.faulted;
  assign vec_length_bad = !ex_decoded_q.vec_cfg &&
      ((rs1_value < XLEN'(VLEN_MIN)) || (rs1_value > XLEN'(VLEN_MAX)));
  assign vec_shift_bad = ex_decoded_q.vec_uses_shift && (rs2_value[2:0] > 3'(PROD_SHIFT_MAX));
  assign vec_illegal = ex_decoded_q.is_vec && (vec_length_bad || vec_shift_bad || vq_faulted);
  assign vec_wait = ex_decoded_q.is_vec && !vec_illegal && vq_full;

  // A vector instruction never raises the load, store, jump, ECALL or EBREAK
  // traps, so the push leaves them out and forwarded load data reaches it
  // through the length check alone
  assign vec_push = ex_valid_q && ex_decoded_q.is_vec && !irq_due && !ex_fault_q &&
      !ex_decoded_q.illegal && !vec_illegal && !vq_full && !mem_trap;

  always_comb begin
    vec_instr         = '0;
    vec_instr.pc      = ex_pc_q[ITCM_AW-1:0];
    vec_instr.vclass  = vclass_e'(ex_decoded_q.funct3);
    vec_instr.func    = ex_instr_q[31:25];
    vec_instr.mods    = ex_decoded_q.rd;
    vec_instr.len     = rs1_value[VLEN_W-1:0];
    vec_instr.data    = rs1_value;
    vec_instr.operand = rs2_value;
  end

  assign alu_vq.instr = vec_instr;
  assign mac_vq.instr = vec_instr;
  assign alu_vq.push  = vec_push && !ex_decoded_q.vec_mac;
  assign mac_vq.push  = vec_push && ex_decoded_q.vec_mac;

  // ==========================================================================
  // Execute: exceptions, interrupts and hold
  // ==========================================================================
  always_comb begin
    ex_exception = 1'b1;
    ex_cause = EXC_ILLEGAL;
    ex_tval = ex_instr_q;
    if (ex_fault_q) begin
      ex_cause = EXC_FETCH_FAULT;
      ex_tval  = ex_pc_q;
    end else if (ex_decoded_q.illegal || vec_illegal) begin
      ex_cause = EXC_ILLEGAL;
      ex_tval  = ex_instr_q;
    end else if (jump && jump_target[1]) begin
      ex_cause = EXC_FETCH_MISALIGN;
      ex_tval  = jump_target;
    end else if (ex_decoded_q.is_ecall) begin
      ex_cause = EXC_ECALL_M;
      ex_tval  = '0;
    end else if (ex_decoded_q.is_ebreak) begin
      ex_cause = EXC_BREAKPOINT;
      ex_tval  = ex_pc_q;
    end else if (lsu_misaligned) begin
      ex_cause = ex_decoded_q.is_store ? EXC_STORE_MISALIGN : EXC_LOAD_MISALIGN;
      ex_tval  = ex_addr;
    end else if (lsu_fault) begin
      ex_cause = ex_decoded_q.is_store ? EXC_STORE_FAULT : EXC_LOAD_FAULT;
      ex_tval  = ex_addr;
    end else begin
      ex_exception = 1'b0;
    end
  end

  // A divide in EX is never interrupted, so it completes first. The trap in
  // MEM is left out because it flushes EX, and the MEM trap registers are read
  // only with mem_valid_q. That keeps the register bus error off those
  // registers.
  assign irq_take = ex_valid_q && irq_due && !ex_decoded_q.is_div;

  // Hold, redirect and WFI concern divides, vector instructions, jumps, MRET
  // and WFI, which never raise the load, store, ECALL or EBREAK traps. They
  // leave those checks out, so forwarded load data stays off the fetch request.
  assign ex_request = ex_valid_q && !(irq_due && !ex_decoded_q.is_div) && !ex_fault_q && !ex_decoded_q.illegal;
  assign jump_request = ex_request && ((jump && !jump_target[1]) || ex_decoded_q.is_mret);
  assign wfi_request = ex_request && ex_decoded_q.is_wfi;

  assign ex_hold = ex_request && ((ex_decoded_q.is_div && !div_last) || vec_wait);
  assign ex_leave = ex_valid_q && !mem_trap && !ex_hold;

  // The trap in MEM comes last, behind the register bus error, so it is
  // left out of ex_ok_early and applied at the last level.
  assign ex_ok_early = ex_valid_q && !ex_hold && !(irq_due && !ex_decoded_q.is_div) && !ex_exception;
  assign ex_ok = ex_ok_early && !mem_trap;

  assign ex_redirect = jump_request && !mem_trap;
  assign ex_redirect_pc = ex_decoded_q.is_mret ? mepc : jump_target;
  assign wfi_enter = wfi_request && !mem_trap;

  // A loop end that jumps keeps its count. Fetch drops the step in a trap
  // cycle.
  assign loop_step = (ex_ok_early && !jump_request) ? ex_loop_step_q : '0;

  always_comb begin
    unique case (ex_decoded_q.res)
      RES_LINK: ex_result = ex_link_q;
      RES_CSR:  ex_result = csr_rdata;
      RES_DIV:  ex_result = div_result;
      default:  ex_result = alu_result;
    endcase
  end

  // ==========================================================================
  // CSRs
  // ==========================================================================
  assign csr_operand = ex_decoded_q.funct3[2] ? XLEN'(ex_decoded_q.rs1) : rs1_value;

  // Of the EX traps only a fetch fault can reach a CSR instruction, because
  // the decoder clears is_csr when it finds one illegal. The access and MRET
  // leave the address and length checks out, so forwarded load data reaches
  // the CSRs as write data only. A trap in MEM wins over both inside.
  mbp_ctl_csr u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .access_i     (ex_valid_q && ex_decoded_q.is_csr && !irq_due && !ex_fault_q),
      .write_i      (ex_decoded_q.csr_write),
      .addr_i       (ex_instr_q[31:20]),
      .op_i         (ex_decoded_q.funct3[1:0]),
      .operand_i    (csr_operand),
      .rdata_o      (csr_rdata),
      .we_o         (csr_we),
      .wdata_o      (csr_wdata),
      .loop_start_i (loop_start),
      .loop_end_i   (loop_end),
      .loop_count_i (loop_count),
      .trap_i       (mem_trap),
      .trap_pc_i    (mem_pc_q),
      .trap_cause_i (trap_cause),
      .trap_tval_i  (trap_tval),
      .mret_i       (ex_request && ex_decoded_q.is_mret),
      .mtvec_o      (mtvec),
      .mepc_o       (mepc),
      .mem_valid_i  (mem_valid_q),
      .mem_pending_i(mem_valid_q && !mem_exception_q),
      .irq_ext_i    (job.irq_ext),
      .irq_allow_i  (job.irq_allow),
      .in_job_i     (in_job_q),
      .alu_faulted_i(alu_vq.faulted),
      .mac_faulted_i(mac_vq.faulted),
      .irq_due_o    (irq_due),
      .irq_pending_o(irq_pending),
      .irq_cause_o  (irq_cause)
  );

  // ==========================================================================
  // EX to MEM
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mem_valid_q <= 1'b0;
    end else begin
      mem_valid_q <= ex_leave || irq_wake;
    end
  end

  // The register bus request has a flop of its own, equal to mem_valid_q and
  // mem_regs_q, so the decoder's master select leaves the fanout of
  // mem_valid_q behind.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      regs_req_q <= 1'b0;
    end else begin
      regs_req_q <= ex_ok && !irq_wake && lsu_regs &&
          (ex_decoded_q.is_load || ex_decoded_q.is_store);
    end
  end

  always_ff @(posedge clk_i) begin
    if (irq_wake) begin
      mem_pc_q        <= wake_pc_q;
      mem_instr_q     <= '0;
      mem_we_q        <= 1'b0;
      mem_load_q      <= 1'b0;
      mem_store_q     <= 1'b0;
      mem_mul_q       <= 1'b0;
      mem_dtcm_q      <= 1'b0;
      mem_regs_q      <= 1'b0;
      mem_alu_push_q  <= 1'b0;
      mem_mac_push_q  <= 1'b0;
      mem_exception_q <= 1'b1;
      mem_cause_q     <= irq_cause;
      mem_tval_q      <= '0;
      mem_loop_step_q <= '0;
    end else begin
      mem_pc_q        <= ex_pc_q;
      mem_instr_q     <= ex_instr_q;
      mem_rd_q        <= ex_decoded_q.rd;
      mem_we_q        <= ex_ok && ex_decoded_q.writes_rd;
      mem_result_q    <= ex_result;
      mem_load_q      <= ex_ok && ex_decoded_q.is_load;
      mem_store_q     <= ex_ok && ex_decoded_q.is_store;
      mem_mul_q       <= ex_decoded_q.is_mul;
      mem_dtcm_q      <= ex_ok && lsu_dtcm && (ex_decoded_q.is_load || ex_decoded_q.is_store);
      mem_regs_q      <= ex_ok && lsu_regs && (ex_decoded_q.is_load || ex_decoded_q.is_store);
      mem_alu_push_q  <= alu_vq.push;
      mem_mac_push_q  <= mac_vq.push;
      mem_funct3_q    <= ex_decoded_q.funct3;
      mem_addr_q      <= ex_addr;
      mem_wdata_q     <= lsu_wdata;
      mem_strobe_q    <= lsu_strobe;
      mem_exception_q <= irq_take || ex_exception;
      mem_cause_q     <= irq_take ? irq_cause : XLEN'(ex_cause);
      mem_tval_q      <= irq_take ? '0 : ex_tval;
      mem_loop_step_q <= loop_step;
    end
  end

  // ==========================================================================
  // Memory stage
  // ==========================================================================
  assign regbus.req = regs_req_q;
  assign regbus.we = mem_store_q;
  assign regbus.host = 1'b0;
  assign regbus.addr = mem_addr_q[REG_AW-1:0];
  assign regbus.wdata = mem_wdata_q;

  // A refused register access traps here, so it is precise. So does a push
  // that a cluster fault in its own cycle kept out of the queue.
  assign regs_err = regs_req_q && regbus.err;
  assign push_dropped = mem_valid_q &&
      ((mem_alu_push_q && alu_vq.dropped) || (mem_mac_push_q && mac_vq.dropped));
  assign mem_trap = mem_valid_q && (mem_exception_q || regs_err || push_dropped);

  always_comb begin
    if (mem_exception_q) begin
      trap_cause = mem_cause_q;
      trap_tval  = mem_tval_q;
    end else if (push_dropped) begin
      trap_cause = XLEN'(EXC_ILLEGAL);
      trap_tval  = mem_instr_q;
    end else begin
      trap_cause = mem_store_q ? XLEN'(EXC_STORE_FAULT) : XLEN'(EXC_LOAD_FAULT);
      trap_tval  = mem_addr_q;
    end
  end
  assign mem_retire = mem_valid_q && !mem_trap;

  mbp_ctl_tcm u_tcm (
      .clk_i           (clk_i),
      .hard_rst_ni     (hard_rst_ni),
      .core_in_reset_i (core_in_reset_i),
      .itcm_req_i      (itcm_req),
      .itcm_addr_i     (itcm_addr),
      .itcm_rdata_o    (itcm_rdata),
      .dtcm_req_i      (mem_valid_q && mem_dtcm_q),
      .dtcm_we_i       (mem_store_q ? mem_strobe_q : 4'h0),
      .dtcm_addr_i     (mem_addr_q[DTCM_AW-1:2]),
      .dtcm_wdata_i    (mem_wdata_q),
      .dtcm_rdata_o    (dtcm_rdata),
      .host_tcm_req_i  (host_tcm_req_i),
      .host_tcm_we_i   (host_tcm_we_i),
      .host_tcm_addr_i (host_tcm_addr_i),
      .host_tcm_wdata_i(host_tcm_wdata_i),
      .host_tcm_wstrb_i(host_tcm_wstrb_i),
      .host_tcm_rdata_o(host_tcm_rdata_o)
  );

  // ==========================================================================
  // MEM to WB
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= mem_retire;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_pc_q        <= mem_pc_q;
    wb_instr_q     <= mem_instr_q;
    wb_rd_q        <= mem_rd_q;
    wb_we_q        <= mem_we_q;
    wb_result_q    <= mem_mul_q ? mul_product : mem_result_q;
    wb_load_q      <= mem_load_q;
    wb_regs_load_q <= mem_load_q && mem_regs_q;
  end

  // Register-bus data goes only to the register file and its write-through
  always_comb begin
    if (wb_regs_load_q) begin
      wb_data = regbus.rdata;
    end else if (wb_load_q) begin
      wb_data = wb_load_data;
    end else begin
      wb_data = wb_result_q;
    end
  end

  // ==========================================================================
  // WFI wait and jobs
  // ==========================================================================

  // A job start wins over an interrupt in the same cycle
  assign job_take = wait_q && job.start;
  assign irq_wake = wait_q && irq_due && !job.start;

  // With mstatus.MIE clear a pending interrupt ends the wait without a trap.
  // The resume redirect is taken from a flop, one cycle later, to keep
  // irq_due off the fetch address path.
  assign irq_resume = wait_q && irq_pending && !irq_due && !job.start;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q   <= 1'b0;
      in_job_q <= 1'b0;
      resume_q <= 1'b0;
    end else begin
      if (wfi_enter) begin
        wait_q <= 1'b1;
      end else if (job_take || irq_wake || irq_resume) begin
        wait_q <= 1'b0;
      end

      resume_q <= irq_resume;

      if (job_take) begin
        in_job_q <= 1'b1;
      end else if (wfi_enter) begin
        in_job_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wfi_enter) begin
      wake_pc_q <= ex_link_q;
    end
  end

  assign job.wfi_wait = wait_q;
  assign job.in_job   = in_job_q;

endmodule
