// ============================================================================
// mbp_evt_irq.sv  Interrupt status, enables and outputs
// ============================================================================

module mbp_evt_irq
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_IRQ-1:0] set_i,

    // Register writes
    input logic [NUM_IRQ-1:0] status_clear_i,
    input logic                   en_host_write_i,
    input logic                   en_ctl_write_i,
    input logic [NUM_IRQ-1:0] wdata_i,

    // Register state
    output logic [NUM_IRQ-1:0] status_o,
    output logic [NUM_IRQ-1:0] en_host_o,
    output logic [NUM_IRQ-1:0] en_ctl_o,

    output logic irq_o,
    output logic irq_ext_o
);

  logic [NUM_IRQ-1:0] status_q;
  logic [NUM_IRQ-1:0] en_host_q;
  logic [NUM_IRQ-1:0] en_ctl_q;
  logic                   irq_q;

  // Sticky status, a set in the cycle of a clear wins
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear_i) | set_i;
    end
  end

  // Enables
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_host_q <= '0;
      en_ctl_q  <= '0;
    end else begin
      if (en_host_write_i) begin
        en_host_q <= wdata_i;
      end
      if (en_ctl_write_i) begin
        en_ctl_q <= wdata_i;
      end
    end
  end

  // Outputs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & en_host_q);
    end
  end

  assign irq_o     = irq_q;
  assign irq_ext_o = |(status_q & en_ctl_q);

  assign status_o  = status_q;
  assign en_host_o = en_host_q;
  assign en_ctl_o  = en_ctl_q;

endmodule
