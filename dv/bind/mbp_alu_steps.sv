// ============================================================================
// mbp_alu_steps.sv  Log of the cycles with an ALU read step
// ============================================================================

module mbp_alu_steps
  import mbp_pkg::*;
#(
    parameter int unsigned LANES = ALU_LANES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic a_req_i
);

  int          file = 0;
  int unsigned cycle;
  string       path;

  // The MAC cluster's load path has fewer lanes and is not logged
  initial begin
    if (LANES == ALU_LANES && $value$plusargs("alu_steps_log=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $error("step log: cannot open %s", path);
    end
  end

  // Cycle 0 is the first cycle after the core reset, as in the retire log
  always_ff @(posedge clk_i) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always @(posedge clk_i) begin
    if (rst_ni && file != 0 && a_req_i) $fdisplay(file, "%0d", cycle);
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule

bind mbp_vlsu mbp_alu_steps #(
    .LANES(LANES)
) u_alu_steps (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .a_req_i(port_a.req)
);
