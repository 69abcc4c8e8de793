// ============================================================================
// mbp_vseq_calendar.sv  Retire calendars of a sequencer
// ============================================================================

module mbp_vseq_calendar
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic fault_i,

    // Retire of a last step
    input logic               insert_store_i,
    input logic               insert_update_i,
    input logic [COUNT_W-1:0] delay_i,
    input logic [ITCM_AW-1:0] pc_i,

    // Retires of this cycle
    output logic               retire_store_o,
    output logic [ITCM_AW-1:0] retire_store_pc_o,
    output logic               retire_update_o,
    output logic [ITCM_AW-1:0] retire_update_pc_o,
    output logic               busy_o
);

  typedef struct packed {
    logic               valid;
    logic [ITCM_AW-1:0] pc;
  } retire_t;

  // Entry i holds the operation that retires i cycles from now. Retires made
  // by a last store and by a last accumulator update keep separate calendars,
  // because one of each can fall in the same cycle.
  retire_t store_cal_q [RETIRE_DEPTH];
  retire_t update_cal_q[RETIRE_DEPTH];

  // A fault keeps only the retires of the next cycle, which belong to stores
  // presented and updates made by the fault cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < RETIRE_DEPTH; i++) begin
        store_cal_q[i]  <= '0;
        update_cal_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < RETIRE_DEPTH; i++) begin
        if (insert_store_i && (delay_i == COUNT_W'(i + 1))) begin
          store_cal_q[i] <= '{valid: 1'b1, pc: pc_i};
        end else if ((i + 1 < RETIRE_DEPTH) && ((i == 0) || !fault_i)) begin
          store_cal_q[i] <= store_cal_q[i+1];
        end else begin
          store_cal_q[i] <= '0;
        end
        if (insert_update_i && (delay_i == COUNT_W'(i + 1))) begin
          update_cal_q[i] <= '{valid: 1'b1, pc: pc_i};
        end else if ((i + 1 < RETIRE_DEPTH) && ((i == 0) || !fault_i)) begin
          update_cal_q[i] <= update_cal_q[i+1];
        end else begin
          update_cal_q[i] <= '0;
        end
      end
    end
  end

  assign retire_store_o     = store_cal_q[0].valid;
  assign retire_update_o    = update_cal_q[0].valid;
  assign retire_store_pc_o  = store_cal_q[0].pc;
  assign retire_update_pc_o = update_cal_q[0].pc;

  always_comb begin
    busy_o = 1'b0;
    for (int unsigned i = 0; i < RETIRE_DEPTH; i++) begin
      busy_o |= store_cal_q[i].valid || update_cal_q[i].valid;
    end
  end

endmodule
