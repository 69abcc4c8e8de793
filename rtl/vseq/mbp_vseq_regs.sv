// ============================================================================
// mbp_vseq_regs.sv  Sequencer fault state and register page
// ============================================================================

module mbp_vseq_regs
  import mbp_pkg::*;
#(
    parameter bit          IS_MAC   = 1'b0,
    parameter int unsigned NUM_ACCS = ALU_ACCS,
    parameter int unsigned LEVEL_W  = $clog2(VQ_DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    mbp_regbus_if.slave regs,

    // Faults
    input  logic               fault_i,
    input  logic               refused_i,
    input  logic [ITCM_AW-1:0] refused_pc_i,
    input  logic [ITCM_AW-1:0] head_pc_i,
    input  logic               reads_left_i,
    output logic               faulted_o,
    output logic               clear_write_o,
    output logic               halt_o,
    output logic               irq_fault_o,

    // Status
    input  logic                busy_i,
    input  logic [ LEVEL_W-1:0] level_i,
    input  logic                retire_store_i,
    input  logic                retire_update_i,
    input  logic [NUM_ACCS-1:0] acc_ovf_i,
    output logic [NUM_ACCS-1:0] acc_ovf_clear_o
);

  // ==========================================================================
  // Faults and status
  // ==========================================================================
  logic                  faulted_q;
  vfault_e               cause_q;
  logic    [ITCM_AW-1:0] fault_pc_q;
  logic    [   XLEN-1:0] retired_q;
  logic                  clear_write;
  logic    [PAGE_AW-1:0] reg_offset;

  logic                  clear_pending_q;
  logic                  clear_now;

  assign reg_offset = regs.addr[PAGE_AW-1:0];
  assign clear_write = regs.req && regs.we && (reg_offset == VSEQ_CTRL) &&
                       regs.wdata[VSEQ_CTRL_CLEAR];

  // A CLEAR waits until the reads presented by the fault cycle have come
  // back, so their dropped data can never reach an operation started after it
  assign clear_now = faulted_q && (clear_write || clear_pending_q) && !reads_left_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      faulted_q       <= 1'b0;
      clear_pending_q <= 1'b0;
      cause_q         <= VFAULT_NONE;
      fault_pc_q      <= '0;
      irq_fault_o     <= 1'b0;
    end else begin
      irq_fault_o <= fault_i;
      if (fault_i) begin
        faulted_q  <= 1'b1;
        cause_q    <= refused_i ? VFAULT_REFUSED : VFAULT_CONFIG;
        fault_pc_q <= refused_i ? refused_pc_i : head_pc_i;
      end else if (clear_now) begin
        faulted_q       <= 1'b0;
        clear_pending_q <= 1'b0;
        cause_q         <= VFAULT_NONE;
        fault_pc_q      <= '0;
      end else if (faulted_q && clear_write) begin
        clear_pending_q <= 1'b1;
      end
    end
  end

  // Data that reached the lanes by the fault cycle still moves through the
  // datapath for a few cycles (three in the ALU, six up to the MAC dump), so
  // the store path stays closed that long even when CLEAR comes at once. A
  // BFLY4 or DEMAP stores nothing after the fault. The last words of a DEMAP
  // step decided by then come to the store port ten cycles after it, for
  // presentation in the next cycle.
  localparam int unsigned SETTLE_W = IS_MAC ? 4 : 3;
  localparam logic [SETTLE_W-1:0] SETTLE_CYCLES = IS_MAC ? SETTLE_W'(10) : SETTLE_W'(3);

  logic [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (fault_i) begin
      settle_q <= SETTLE_CYCLES;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - SETTLE_W'(1);
    end
  end

  assign halt_o = fault_i || faulted_q || (settle_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      retired_q <= retired_q + XLEN'(retire_store_i) + XLEN'(retire_update_i);
    end
  end

  // ==========================================================================
  // Register page
  // ==========================================================================
  logic            reg_known;
  logic [XLEN-1:0] reg_value;
  logic [XLEN-1:0] status_word;

  always_comb begin
    status_word                           = '0;
    status_word[VSEQ_STATUS_FAULT]        = faulted_q;
    status_word[VSEQ_STATUS_BUSY]         = busy_i;
    status_word[VSEQ_STATUS_CAUSE_LSB+:2] = cause_q;
    status_word[VSEQ_STATUS_LEVEL_LSB+:3] = 3'(level_i);
  end

  always_comb begin
    reg_known = 1'b1;
    reg_value = '0;
    case (reg_offset)
      VSEQ_STATUS:   reg_value = status_word;
      VSEQ_FAULT_PC: reg_value = XLEN'(fault_pc_q);
      VSEQ_CTRL:     reg_value = '0;
      VSEQ_RETIRED:  reg_value = retired_q;
      VSEQ_ACC_OVF:  reg_value = XLEN'(acc_ovf_i);
      default:       reg_known = 1'b0;
    endcase
  end

  assign regs.err = regs.req && !reg_known;
  assign acc_ovf_clear_o = (regs.req && regs.we && (reg_offset == VSEQ_ACC_OVF)) ?
                           regs.wdata[NUM_ACCS-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      regs.rdata <= '0;
    end else if (regs.req && !regs.we) begin
      regs.rdata <= reg_known ? reg_value : '0;
    end else if (IS_MAC) begin
      // The MAC page ORs in the result FIFO's read data
      regs.rdata <= '0;
    end
  end

  assign faulted_o     = faulted_q;
  assign clear_write_o = clear_write;

endmodule
