// ============================================================================
// mbp_core_clock.sv  Controller cycle count for the testbench
// ============================================================================

module mbp_core_clock (
    input logic clk_i,
    input logic rst_ni
);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      mbp_tb_pkg::core_count <= 0;
    end else begin
      mbp_tb_pkg::core_count <= mbp_tb_pkg::core_count + 1;
    end
  end

  always @(rst_ni) begin
    mbp_tb_pkg::core_running = rst_ni === 1'b1;
  end

endmodule

bind mbp_ctl mbp_core_clock u_core_clock (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
