// ============================================================================
// mbp_ctl_csr.sv  Machine CSRs, counters, trap entry and interrupts
// ============================================================================

module mbp_ctl_csr
  import mbp_pkg::*;
  import mbp_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CSR instruction in EX
    input  logic            access_i,
    input  logic            write_i,
    input  logic [    11:0] addr_i,
    input  logic [     1:0] op_i,
    input  logic [XLEN-1:0] operand_i,
    output logic [XLEN-1:0] rdata_o,
    output logic            we_o,
    output logic [XLEN-1:0] wdata_o,

    // Loop registers, held in fetch
    input logic [NUM_HWLOOPS-1:0][LOOP_PC_W-1:0] loop_start_i,
    input logic [NUM_HWLOOPS-1:0][LOOP_PC_W-1:0] loop_end_i,
    input logic [NUM_HWLOOPS-1:0][     XLEN-1:0] loop_count_i,

    // Trap entry in MEM and return in EX
    input  logic            trap_i,
    input  logic [XLEN-1:0] trap_pc_i,
    input  logic [XLEN-1:0] trap_cause_i,
    input  logic [XLEN-1:0] trap_tval_i,
    input  logic            mret_i,
    output logic [XLEN-1:0] mtvec_o,
    output logic [XLEN-1:0] mepc_o,

    // Retire count: an instruction in MEM, which retires unless it traps,
    // and one still in MEM that raised no trap in EX
    input logic mem_valid_i,
    input logic mem_pending_i,

    // Interrupt sources
    input  logic            irq_ext_i,
    input  logic            irq_allow_i,
    input  logic            in_job_i,
    input  logic            alu_faulted_i,
    input  logic            mac_faulted_i,
    output logic            irq_due_o,
    output logic            irq_pending_o,
    output logic [XLEN-1:0] irq_cause_o
);

  logic            mie_bit_q;
  logic            mpie_q;
  logic [XLEN-1:0] mie_q;
  logic [XLEN-1:0] mtvec_q;
  logic [XLEN-1:0] mscratch_q;
  logic [XLEN-1:0] mepc_q;
  logic [XLEN-1:0] mcause_q;
  logic [XLEN-1:0] mtval_q;
  logic [    63:0] mcycle_q;
  logic [    63:0] minstret_q;
  logic            minstret_skip_q;

  logic [    63:0] minstret_seen;
  logic [XLEN-1:0] mstatus;
  logic [XLEN-1:0] mip;
  logic [XLEN-1:0] wdata;
  logic            we_early;
  logic [    63:0] minstret_next;
  logic            minstret_skip;
  logic [    63:0] mcycle_step;
  logic [    63:0] mcycle_written;
  logic            pending_alu;
  logic            pending_mac;
  logic            pending_ext;
  logic            due_alu;
  logic            due_mac;
  logic            due_ext;

  // ==========================================================================
  // Read
  // ==========================================================================

  // Instructions older than the reader and still in MEM count as retired
  assign minstret_seen = 64'(prefix_add(minstret_q, 64'd0, mem_pending_i && !minstret_skip_q));

  assign mstatus       = MSTATUS_MPP | (XLEN'(mpie_q) << MSTATUS_MPIE) | (XLEN'(mie_bit_q) << MSTATUS_MIE);
  assign mip           = (XLEN'(irq_ext_i) << MIE_MEIE) | (XLEN'(alu_faulted_i) << MIE_ALU_FAULT) |
      (XLEN'(mac_faulted_i) << MIE_MAC_FAULT);

  always_comb begin
    unique case (addr_i)
      CSR_MSTATUS:   rdata_o = mstatus;
      CSR_MISA:      rdata_o = MISA_VALUE;
      CSR_MIE:       rdata_o = mie_q;
      CSR_MTVEC:     rdata_o = mtvec_q;
      CSR_MSCRATCH:  rdata_o = mscratch_q;
      CSR_MEPC:      rdata_o = mepc_q;
      CSR_MCAUSE:    rdata_o = mcause_q;
      CSR_MTVAL:     rdata_o = mtval_q;
      CSR_MIP:       rdata_o = mip;
      CSR_MCYCLE:    rdata_o = mcycle_q[XLEN-1:0];
      CSR_MCYCLEH:   rdata_o = mcycle_q[63:XLEN];
      CSR_MINSTRET:  rdata_o = minstret_seen[XLEN-1:0];
      CSR_MINSTRETH: rdata_o = minstret_seen[63:XLEN];
      CSR_LP0_START: rdata_o = XLEN'({loop_start_i[0], 2'b00});
      CSR_LP0_END:   rdata_o = XLEN'({loop_end_i[0], 2'b00});
      CSR_LP0_COUNT: rdata_o = loop_count_i[0];
      CSR_LP1_START: rdata_o = XLEN'({loop_start_i[1], 2'b00});
      CSR_LP1_END:   rdata_o = XLEN'({loop_end_i[1], 2'b00});
      CSR_LP1_COUNT: rdata_o = loop_count_i[1];
      default:       rdata_o = '0;
    endcase
  end

  // ==========================================================================
  // Write value
  // ==========================================================================
  always_comb begin
    unique case (op_i)
      2'b10:   wdata = rdata_o | operand_i;
      2'b11:   wdata = rdata_o & ~operand_i;
      default: wdata = operand_i;
    endcase
  end

  // access_i does not wait for a trap in MEM, which takes priority over the
  // write in every register below. we_o leaves the trap out as well, and
  // fetch applies it at its last level.
  assign we_early = access_i && write_i;
  assign we_o     = we_early;
  assign wdata_o  = wdata;

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mie_bit_q  <= 1'b0;
      mpie_q     <= 1'b0;
      mie_q      <= '0;
      mtvec_q    <= '0;
      mscratch_q <= '0;
      mepc_q     <= '0;
      mcause_q   <= '0;
      mtval_q    <= '0;
    end else if (trap_i) begin
      mepc_q    <= trap_pc_i & ~XLEN'(3);
      mcause_q  <= trap_cause_i;
      mtval_q   <= trap_tval_i;
      mpie_q    <= mie_bit_q;
      mie_bit_q <= 1'b0;
    end else if (mret_i) begin
      mie_bit_q <= mpie_q;
      mpie_q    <= 1'b1;
    end else if (we_early) begin
      unique case (addr_i)
        CSR_MSTATUS: begin
          mie_bit_q <= wdata[MSTATUS_MIE];
          mpie_q    <= wdata[MSTATUS_MPIE];
        end
        CSR_MIE:      mie_q <= wdata & MIE_MASK;
        CSR_MTVEC:    mtvec_q <= {wdata[XLEN-1:2], 2'b00};
        CSR_MSCRATCH: mscratch_q <= wdata;
        CSR_MEPC:     mepc_q <= {wdata[XLEN-1:2], 2'b00};
        CSR_MCAUSE:   mcause_q <= wdata;
        CSR_MTVAL:    mtval_q <= wdata;
        default:      ;
      endcase
    end
  end

  // Counters. The trap in MEM comes late, so it picks the cycle count last.
  assign mcycle_step = 64'(prefix_add(mcycle_q, 64'd0, 1'b1));

  always_comb begin
    mcycle_written = mcycle_step;
    if (we_early && addr_i == CSR_MCYCLE) begin
      mcycle_written = {mcycle_q[63:XLEN], wdata};
    end else if (we_early && addr_i == CSR_MCYCLEH) begin
      mcycle_written = {wdata, mcycle_q[XLEN-1:0]};
    end
  end

  // A write to minstret stores the value as written and skips the
  // retire of the writing instruction in the next cycle, so no decrement
  // follows the 64-bit add of minstret_seen. A trap in MEM neither writes
  // nor retires, so it holds minstret at the last level.
  always_comb begin
    minstret_next = minstret_q;
    minstret_skip = 1'b0;
    if (we_early && addr_i == CSR_MINSTRET) begin
      minstret_next = {minstret_seen[63:XLEN], wdata};
      minstret_skip = 1'b1;
    end else if (we_early && addr_i == CSR_MINSTRETH) begin
      minstret_next = {wdata, minstret_seen[XLEN-1:0]};
      minstret_skip = 1'b1;
    end else if (mem_valid_i && !minstret_skip_q) begin
      minstret_next = 64'(prefix_add(minstret_q, 64'd0, 1'b1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mcycle_q        <= '0;
      minstret_q      <= '0;
      minstret_skip_q <= 1'b0;
    end else begin
      mcycle_q        <= trap_i ? mcycle_step : mcycle_written;
      minstret_q      <= trap_i ? minstret_q : minstret_next;
      minstret_skip_q <= !trap_i && minstret_skip;
    end
  end

  assign mtvec_o = mtvec_q;
  assign mepc_o = mepc_q;

  // ==========================================================================
  // Interrupts, ALU fault first, then MAC fault, then external
  // ==========================================================================
  assign due_alu = mie_bit_q && mie_q[MIE_ALU_FAULT] && alu_faulted_i;
  assign due_mac = mie_bit_q && mie_q[MIE_MAC_FAULT] && mac_faulted_i;
  assign due_ext = mie_bit_q && mie_q[MIE_MEIE] && irq_ext_i && irq_allow_i && !in_job_i;
  assign irq_due_o = due_alu || due_mac || due_ext;

  // Pending and enabled in mie, whatever mstatus.MIE holds
  assign pending_alu = mie_q[MIE_ALU_FAULT] && alu_faulted_i;
  assign pending_mac = mie_q[MIE_MAC_FAULT] && mac_faulted_i;
  assign pending_ext = mie_q[MIE_MEIE] && irq_ext_i && irq_allow_i && !in_job_i;
  assign irq_pending_o = pending_alu || pending_mac || pending_ext;

  always_comb begin
    if (due_alu) begin
      irq_cause_o = {1'b1, 26'd0, INT_ALU_FAULT};
    end else if (due_mac) begin
      irq_cause_o = {1'b1, 26'd0, INT_MAC_FAULT};
    end else begin
      irq_cause_o = {1'b1, 26'd0, INT_EXTERNAL};
    end
  end

endmodule
