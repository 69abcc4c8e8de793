// ============================================================================
// top_hard_reset_req.svh  One-cycle hard resets on waiting requests and reads
// ============================================================================

localparam logic [17:0] WAIT_EVT_IRQ_STATUS  = 18'h2_1000;
localparam logic [17:0] WAIT_XBAR_OWN_TABLE  = 18'h2_2004;
localparam logic [17:0] WAIT_DMA_HEAD        = 18'h2_3004;
localparam logic [17:0] WAIT_DMA_STATUS      = 18'h2_3008;
localparam logic [17:0] WAIT_DMA_DONE_COUNT  = 18'h2_3014;
localparam logic [31:0] WAIT_FIRST_HEAD      = 32'h0000_1A50;
localparam int unsigned WAIT_STALL_ALL       = 100;
localparam int unsigned WAIT_LEAST_CYCLES    = 4;
localparam int unsigned WAIT_LEAST_STEPS     = 8;

typedef enum int unsigned {
  WAIT_AR,
  WAIT_AW,
  WAIT_W
} wait_channel_e;

// Requests waiting for their handshake
logic ar_waits;
logic aw_waits;
logic w_waits;
logic axi_valid;

assign ar_waits  = m_axi_arvalid === 1'b1 && m_axi_arready === 1'b0;
assign aw_waits  = m_axi_awvalid === 1'b1 && m_axi_awready === 1'b0;
assign w_waits   = m_axi_wvalid === 1'b1 && m_axi_wready === 1'b0;
assign axi_valid = m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0;

// Read steps presented at a port, and returns at the banks and ports
logic                          dma_read_step;
logic                          alu_read_step;
logic [mbp_pkg::NUM_BANKS-1:0] bank_return;
logic [mbp_pkg::NUM_PORTS-1:0] port_return;

assign dma_read_step = dut.port_bus[mbp_pkg::PORT_DMA].req === 1'b1 &&
    dut.port_bus[mbp_pkg::PORT_DMA].write === 1'b0;
assign alu_read_step = dut.port_bus[mbp_pkg::PORT_ALU_A].req === 1'b1 &&
    dut.port_bus[mbp_pkg::PORT_ALU_A].write === 1'b0;

for (genvar b = 0; b < mbp_pkg::NUM_BANKS; b++) begin : g_bank
  assign bank_return[b] = dut.bank_bus[b].rvalid !== 1'b0;
end

for (genvar i = 0; i < mbp_pkg::NUM_PORTS; i++) begin : g_port
  assign port_return[i] = dut.port_bus[i].rvalid !== 1'b0;
end

task automatic hook_configure();
endtask

task automatic hook_before_release();
endtask

// ============================================================================
// Reset and its checks
// ============================================================================

// Reset is low for cycle reset_cycle alone. The registers are read and
// written in the first cycle after it, and every AXI valid and bank or port
// return must be low in that cycle.
task automatic reset_once(input string what, input longint unsigned reset_cycle);
  longint unsigned                       first_cycle;
  logic            [                31:0] glb_ctrl;
  logic                                   valid_after;
  logic            [mbp_pkg::NUM_BANKS-1:0] bank_returns;
  logic            [mbp_pkg::NUM_PORTS-1:0] port_returns;

  first_cycle = reset_cycle + 1;
  fork
    clkrst.reset_at(reset_cycle, 1);
    begin
      clkrst.wait_until_cycle(first_cycle + 1);
      valid_after  = axi_valid;
      bank_returns = bank_return;
      port_returns = port_return;
    end
    host.write_at(first_cycle, WAIT_DMA_HEAD, WAIT_FIRST_HEAD);
    host.read_at(first_cycle, HOST_GLB_CTRL, glb_ctrl);
  join
  $display("hard reset in cycle %0d on %s", reset_cycle, what);

  if (valid_after) begin
    note_error($sformatf("AXI valid high in the first cycle after reset on %s", what));
  end
  if (bank_returns != '0 || port_returns != '0) begin
    note_error($sformatf("bank returns %b and port returns %b in the first cycle after reset on %s",
                         bank_returns, port_returns, what));
  end
  if (glb_ctrl !== 32'(1) << CTRL_CORE_RST) begin
    note_error($sformatf("GLB_CTRL 0x%h in the first cycle after the hard reset", glb_ctrl));
  end

  // Reset values
  host.read_check(WAIT_DMA_HEAD, WAIT_FIRST_HEAD);
  host.read_check(WAIT_DMA_STATUS, 32'h0);
  host.read_check(WAIT_DMA_DONE_COUNT, 32'h0);
  host.read_check(WAIT_XBAR_OWN_TABLE, 32'h0);
  host.read_check(WAIT_EVT_IRQ_STATUS, 32'h0);
  host.read_check(HOST_MBX_C2H_MSG0, 32'h0);
  if (irq !== 1'b0) note_error("irq_o high after the hard reset");
endtask

// ============================================================================
// Reset on a waiting request
// ============================================================================

// The system memory holds the ready of one channel low, so its request
// still waits in the cycle after it is seen
task automatic reset_on_wait(input wait_channel_e channel);
  int unsigned            background;
  longint unsigned        reset_cycle;
  logic                   waiting;
  string                  what;

  case (channel)
    WAIT_AR: begin
      background = sysmem.ar_stall;
      sysmem.ar_stall = WAIT_STALL_ALL;
    end
    WAIT_AW: begin
      background = sysmem.aw_stall;
      sysmem.aw_stall = WAIT_STALL_ALL;
    end
    default: begin
      background = sysmem.w_stall;
      sysmem.w_stall = WAIT_STALL_ALL;
    end
  endcase
  what = channel == WAIT_AR ? "a waiting AR" : channel == WAIT_AW ? "a waiting AW" :
      "a waiting W beat";

  poll_hold = 1'b1;
  wait (!host.read_busy);
  case (channel)
    WAIT_AR: repeat (WAIT_LEAST_CYCLES) @(negedge clk iff ar_waits);
    WAIT_AW: repeat (WAIT_LEAST_CYCLES) @(negedge clk iff aw_waits);
    default: repeat (WAIT_LEAST_CYCLES) @(negedge clk iff w_waits);
  endcase
  reset_cycle = cycle + 1;

  fork
    reset_once(what, reset_cycle);
    begin
      clkrst.wait_until_cycle(reset_cycle + 1);
      waiting = channel == WAIT_AR ? ar_waits : channel == WAIT_AW ? aw_waits : w_waits;
    end
  join
  if (!waiting) note_error($sformatf("no request waited in reset cycle %0d", reset_cycle));

  case (channel)
    WAIT_AR: sysmem.ar_stall = background;
    WAIT_AW: sysmem.aw_stall = background;
    default: sysmem.w_stall = background;
  endcase
endtask

// ============================================================================
// Reset on a bank read step
// ============================================================================

// The port presents read steps on every cycle of a run, so the reset falls
// on the next cycle of the run. That step and the one before it, which
// enters its bank in the reset cycle, must make no access and no return.
task automatic reset_on_read(input bit from_dma);
  longint unsigned reset_cycle;
  logic            presented;
  string           what;

  what = from_dma ? "a DMA bank read" : "an ALU cluster bank read";
  poll_hold = 1'b1;
  wait (!host.read_busy);
  if (from_dma) repeat (WAIT_LEAST_STEPS) @(negedge clk iff dma_read_step);
  else repeat (WAIT_LEAST_STEPS) @(negedge clk iff alu_read_step);
  reset_cycle = cycle + 1;

  fork
    reset_once(what, reset_cycle);
    begin
      clkrst.wait_until_cycle(reset_cycle + 1);
      presented = from_dma ? dma_read_step : alu_read_step;
    end
  join
  if (!presented) note_error($sformatf("no read step presented in reset cycle %0d", reset_cycle));
endtask

// ============================================================================
// Run again
// ============================================================================

// Only the last run goes on to the end, and it is the model's run
task automatic restart_run();
  string path;

  sysmem.memory.delete();
  if ($value$plusargs("sysmem=%s", path)) sysmem.load(path);
  load_program();
  poll_hold = 1'b0;
  release_core();
endtask

task automatic hook_running();
  reset_on_wait(WAIT_AR);
  restart_run();
  reset_on_read(1'b0);
  restart_run();
  reset_on_read(1'b1);
  restart_run();
  reset_on_wait(WAIT_AW);
  restart_run();
  reset_on_wait(WAIT_W);
  restart_run();
  wait (program_done);
endtask

task automatic hook_after_end();
endtask
