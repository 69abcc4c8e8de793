// ============================================================================
// mbp_dfe_trace.sv  Front-end buffer write log
// ============================================================================

module mbp_dfe_trace
  import mbp_pkg::*;
(
    input logic                      clk_i,
    input logic                      req,
    input logic                      write,
    input logic [        BANK_W-1:0] bank,
    input logic [      OFFSET_W-1:0] offset,
    input logic [      SAMPLE_W-1:0] data,
    input logic [SAMPLE_INDEX_W-1:0] index
);

  int    log_file = 0;
  string log_name;
  string log_path;

  initial begin
    if ($value$plusargs("dfe_store_log=%s", log_name)) begin
      log_path = $sformatf("%s.%m", log_name);
      log_file = $fopen(log_path, "w");
    end
  end

  // A run started again after a hard reset keeps only its own stores
  task automatic restart();
    if (log_file == 0) return;
    $fclose(log_file);
    log_file = $fopen(log_path, "w");
  endtask

  // A step presented in cycle p enters its bank in p+1
  always @(posedge clk_i) begin
    if (log_file != 0 && mbp_tb_pkg::core_running && req === 1'b1 && write === 1'b1) begin
      $fwrite(log_file, "%0d %0h %0d %0d %08x\n", mbp_tb_pkg::core_count + 1, index, bank, offset,
              data);
      $fflush(log_file);
    end
  end

endmodule

bind mbp_dfe_chan mbp_dfe_trace u_dfe_trace (
    .clk_i (clk_i),
    .req   (port.req),
    .write (port.write),
    .bank  (port.bank),
    .offset(port.desc.offset),
    .data  (port.wdata[0]),
    .index (candidate.index)
);
