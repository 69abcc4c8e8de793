// ============================================================================
// mbp_ctl_chk.sv  Controller pipeline and handshake assertions
// ============================================================================

module mbp_ctl_chk
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_in_reset_i,

    // Vector queues
    input logic alu_push_i,
    input logic alu_full_i,
    input logic alu_faulted_i,
    input logic mac_push_i,
    input logic mac_full_i,
    input logic mac_faulted_i,

    // Pipeline
    input logic            redirect_i,
    input logic [XLEN-1:0] redirect_pc_i,
    input logic            if_valid_i,
    input logic [XLEN-1:0] if_pc_i,
    input logic            ex_valid_i,
    input logic [XLEN-1:0] ex_pc_i,
    input logic            ex_redirect_i,
    input logic            ex_hold_i,
    input logic            wfi_enter_i,
    input logic            ex_ok_i,
    input logic            ex_exception_i,
    input logic            irq_take_i,
    input logic            ex_div_i,
    input logic            vec_wait_i,
    input logic            ex_vec_i,
    input logic            ex_vec_mac_i,
    input logic            ex_jump_taken_i,
    input logic            ex_mret_i,
    input logic            ex_wfi_i,
    input logic            mem_valid_i,
    input logic            mem_exception_i,
    input logic            mem_trap_i,
    input logic            wb_valid_i,
    input logic [XLEN-1:0] wb_pc_i,
    input logic            itcm_req_i,

    // Operand forwarding
    input logic            ex_mul_i,
    input logic [     4:0] ex_rs1_addr_i,
    input logic [     4:0] ex_rs2_addr_i,
    input logic            ex_uses_rs1_i,
    input logic            ex_uses_rs2_i,
    input logic [XLEN-1:0] ex_rs1_reg_i,
    input logic [XLEN-1:0] ex_rs2_reg_i,
    input logic            mem_we_i,
    input logic [     4:0] mem_rd_i,
    input logic [XLEN-1:0] mem_result_i,
    input logic            wb_we_i,
    input logic [     4:0] wb_rd_i,
    input logic            wb_regs_load_i,
    input logic [XLEN-1:0] wb_data_i,
    input logic [XLEN-1:0] rs1_value_i,
    input logic [XLEN-1:0] rs2_value_i,
    input logic            ex_jump_i,
    input logic [XLEN-1:0] jump_rs1_i,
    input logic [XLEN-1:0] jump_rs2_i,
    input logic [XLEN-1:0] mul_a_i,
    input logic [XLEN-1:0] mul_b_i,
    input logic            ex_shift_i,
    input logic [XLEN-1:0] shift_value_i,
    input logic [     4:0] shift_rs2_i,

    // Counters
    input logic retire_i,
    input logic minstret_skip_i,

    // Divider
    input logic div_start_i,
    input logic div_busy_i,
    input logic div_last_i,

    // Register bus
    input logic              regbus_req_i,
    input logic [REG_AW-1:0] regbus_addr_i,

    // Jobs
    input logic job_start_i,
    input logic job_take_i,
    input logic            wfi_wait_i,
    input logic            irq_wake_i,
    input logic            irq_resume_i,
    input logic [XLEN-1:0] wake_pc_i,

    // Host TCM port
    input logic        host_tcm_req_i,
    input logic        host_tcm_we_i,
    input logic [16:0] host_tcm_addr_i,
    input logic [ 3:0] host_tcm_wstrb_i
);

  // ==========================================================================
  // Vector issue
  // ==========================================================================
  a_alu_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alu_push_i |-> !alu_full_i && !alu_faulted_i);

  a_mac_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mac_push_i |-> !mac_full_i && !mac_faulted_i);

  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alu_push_i && mac_push_i));

  a_no_push_on_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_trap_i |-> !alu_push_i && !mac_push_i);

  a_no_push_after_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_trap_i |=> !alu_push_i && !mac_push_i);

  // ==========================================================================
  // Pipeline
  // ==========================================================================
  a_if_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) if_valid_i |-> if_pc_i[1:0] == 2'b00);

  a_ex_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_valid_i |-> ex_pc_i[1:0] == 2'b00);

  a_wb_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_i |-> wb_pc_i[1:0] == 2'b00);

  // At most one retire a cycle, each from an instruction that left MEM without a trap
  a_retire_from_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_i |-> $past(
      mem_valid_i && !mem_trap_i
  ));

  // A trapping instruction never reaches WB
  a_trap_not_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_trap_i |=> !wb_valid_i);

  // Handler, branch target and job entry reach EX exactly three cycles after the redirect
  a_redirect_to_ex :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (redirect_i && (mem_trap_i || ex_redirect_i || job_take_i)) |->
      ##3 (ex_valid_i && ex_pc_i == $past(
      redirect_pc_i, 3
  )));

  // Hold, redirect and WFI leave out the checks that cannot fail for their
  // instructions, and must still agree with the decisions made after all of
  // them. The hold also leaves out the trap in MEM.
  logic hold_full;
  logic redirect_full;
  logic wfi_full;

  assign hold_full = ex_valid_i && !mem_trap_i && !irq_take_i && !ex_exception_i &&
      ((ex_div_i && !div_last_i) || vec_wait_i);
  assign redirect_full = ex_ok_i && (ex_jump_taken_i || ex_mret_i);
  assign wfi_full = ex_ok_i && ex_wfi_i;

  a_hold_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i && !mem_trap_i |-> ex_hold_i === hold_full);

  a_redirect_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_valid_i |-> ex_redirect_i === redirect_full);

  a_wfi_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_valid_i |-> wfi_enter_i === wfi_full);

  a_push_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i |-> alu_push_i === (ex_ok_i && ex_vec_i && !ex_vec_mac_i) &&
      mac_push_i === (ex_ok_i && ex_vec_i && ex_vec_mac_i));

  a_trap_flushes_ex :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_trap_i |=> !mem_valid_i || mem_exception_i);

  // ==========================================================================
  // Divider
  // ==========================================================================
  a_div_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      div_start_i |=> div_busy_i [* (DIV_CYCLES - 1)] ##1 !div_busy_i);

  a_div_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start_i |-> ##(DIV_CYCLES - 1) div_last_i);

  a_div_ex_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_busy_i |-> ex_valid_i && !mem_valid_i);

  // ==========================================================================
  // Register bus
  // ==========================================================================
  a_regbus_in_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regbus_req_i |-> mem_valid_i && !mem_exception_i);

  a_regbus_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regbus_req_i |-> regbus_addr_i[1:0] == 2'b00);

  // ==========================================================================
  // Operand forwarding
  // ==========================================================================

  // The registered forward selects must give what the stage compares give.
  // Case equality, because an operand read from a register never written is X.
  logic [XLEN-1:0] rs1_expected;
  logic [XLEN-1:0] rs2_expected;
  logic            rs1_regs_load;
  logic            rs2_regs_load;

  always_comb begin
    rs1_expected = ex_rs1_reg_i;
    if (mem_valid_i && mem_we_i && mem_rd_i == ex_rs1_addr_i) begin
      rs1_expected = mem_result_i;
    end else if (wb_valid_i && wb_we_i && wb_rd_i == ex_rs1_addr_i) begin
      rs1_expected = wb_data_i;
    end

    rs2_expected = ex_rs2_reg_i;
    if (mem_valid_i && mem_we_i && mem_rd_i == ex_rs2_addr_i) begin
      rs2_expected = mem_result_i;
    end else if (wb_valid_i && wb_we_i && wb_rd_i == ex_rs2_addr_i) begin
      rs2_expected = wb_data_i;
    end
  end

  // Register-bus data is not forwarded, so an operand whose newest result
  // is a register load in WB holds no defined value and must not be used
  assign rs1_regs_load = wb_valid_i && wb_we_i && wb_regs_load_i && wb_rd_i == ex_rs1_addr_i &&
      !(mem_valid_i && mem_we_i && mem_rd_i == ex_rs1_addr_i);
  assign rs2_regs_load = wb_valid_i && wb_we_i && wb_regs_load_i && wb_rd_i == ex_rs2_addr_i &&
      !(mem_valid_i && mem_we_i && mem_rd_i == ex_rs2_addr_i);

  a_forward_rs1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i && !rs1_regs_load |-> rs1_value_i === rs1_expected);

  a_forward_rs2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i && !rs2_regs_load |-> rs2_value_i === rs2_expected);

  a_register_load_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i && !mem_trap_i |-> !(ex_uses_rs1_i && rs1_regs_load) && !(ex_uses_rs2_i && rs2_regs_load));

  // A branch or JALR waits until its load data comes from the register file
  a_jump_operands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i && ex_jump_i |->
      (!ex_uses_rs1_i || jump_rs1_i === rs1_value_i) && (!ex_uses_rs2_i || jump_rs2_i === rs2_value_i));

  a_forward_mul :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i && ex_mul_i |-> mul_a_i === rs1_value_i && mul_b_i === rs2_value_i);

  a_forward_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i && ex_shift_i |-> shift_value_i === rs1_value_i && shift_rs2_i === rs2_value_i[4:0]);

  // ==========================================================================
  // Counters
  // ==========================================================================

  // A minstret write skips one retire, which must be its own in the next cycle
  a_minstret_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) minstret_skip_i |-> retire_i);

  // ==========================================================================
  // Wait and jobs
  // ==========================================================================
  a_start_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i |-> wfi_wait_i);

  a_no_fetch_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wfi_wait_i && !job_take_i && !irq_wake_i && !redirect_i |-> !itcm_req_i);

  a_wake_is_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_wake_i |=> mem_trap_i);

  // With mstatus.MIE clear the WFI's successor is in EX 4 cycles after the wake
  a_resume_to_ex :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      irq_resume_i |=> !mem_trap_i && !wfi_wait_i ##3 (ex_valid_i && ex_pc_i == $past(
      wake_pc_i, 4
  )));

  // ==========================================================================
  // Host port
  // ==========================================================================

  // A partial ITCM write is a read and a merged write, so nothing may follow it at once
  a_host_merge_gap :
  assert property (@(posedge clk_i)
      (core_in_reset_i && host_tcm_req_i && host_tcm_we_i && !host_tcm_addr_i[16] &&
       host_tcm_wstrb_i != 4'hF) |=> !host_tcm_req_i);

  a_host_only_in_reset :
  assert property (@(posedge clk_i) core_in_reset_i |-> !rst_ni);

endmodule
