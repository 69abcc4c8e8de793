// ============================================================================
// mbp_ctl_trace.sv  Controller commit trace writer
// ============================================================================

module mbp_ctl_trace
  import mbp_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            wb_valid_i,
    input logic [XLEN-1:0] wb_pc_i,
    input logic [XLEN-1:0] wb_instr_i,
    input logic [     4:0] wb_rd_i,
    input logic            wb_we_i,
    input logic [XLEN-1:0] wb_data_i
);

  int                log_file = 0;
  string             log_name;
  longint            cycle = 0;
  logic   [     4:0] rd;
  logic   [XLEN-1:0] value;

  initial begin
    if ($value$plusargs("commit_log=%s", log_name)) begin
      log_file = $fopen(log_name, "w");
      if (log_file == 0) begin
        $error("mbp_ctl_trace: cannot open %s", log_name);
      end
    end
  end

  // Cycle 0 is the first cycle after the core reset ends
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  assign rd    = wb_we_i ? wb_rd_i : 5'd0;
  assign value = (wb_we_i && wb_rd_i != 5'd0) ? wb_data_i : '0;

  always @(posedge clk_i) begin
    if (rst_ni && wb_valid_i && log_file != 0) begin
      $fwrite(log_file, "%08x %08x %0d %08x %0d\n", wb_pc_i, wb_instr_i, rd, value, cycle);
    end
  end

  final begin
    if (log_file != 0) begin
      $fclose(log_file);
    end
  end

endmodule
