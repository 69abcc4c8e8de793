// ============================================================================
// mbp_vseq_retire.sv  Retire log of a cluster sequencer
// ============================================================================

module mbp_vseq_retire
  import mbp_pkg::*;
#(
    parameter bit IS_MAC = 1'b0
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               retire_store_i,
    input logic [ITCM_AW-1:0] retire_store_pc_i,
    input logic               retire_update_i,
    input logic [ITCM_AW-1:0] retire_update_pc_i
);

  int          file = 0;
  int unsigned cycle;
  string       path;

  initial begin
    if ($value$plusargs(IS_MAC ? "retire_log_mac=%s" : "retire_log_alu=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $error("retire log: cannot open %s", path);
    end
  end

  // Cycle 0 is the first cycle after the core reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // A last store and a last update can retire two operations in one cycle
  always @(posedge clk_i) begin
    if (rst_ni && file != 0) begin
      if (retire_store_i) $fdisplay(file, "%0d %0h", cycle, retire_store_pc_i);
      if (retire_update_i) $fdisplay(file, "%0d %0h", cycle, retire_update_pc_i);
      $fflush(file);
    end
  end

endmodule
