// ============================================================================
// top_hard_reset.svh  Hard reset in the middle of traffic
// ============================================================================

localparam logic [17:0] HARD_EVT_IRQ_STATUS = 18'h2_1000;
localparam logic [17:0] HARD_XBAR_OWN_CMD = 18'h2_2000;
localparam logic [17:0] HARD_XBAR_OWN_TABLE = 18'h2_2004;
localparam logic [17:0] HARD_DMA_CTRL = 18'h2_3000;
localparam logic [17:0] HARD_DMA_HEAD = 18'h2_3004;
localparam logic [17:0] HARD_DMA_STATUS = 18'h2_3008;
localparam logic [17:0] HARD_DMA_DONE_COUNT = 18'h2_3014;
localparam logic [17:0] HARD_VSEQ_STATUS = 18'h2_4000;
localparam logic [31:0] HARD_CLAIM_BANK4 = 32'h0000_3040;
localparam logic [31:0] HARD_HOST_LIST = 32'h0000_1200;
localparam logic [31:0] HARD_FIRST_HEAD = 32'h0000_1A50;
localparam logic [31:0] HARD_START = 32'h1;
localparam int unsigned HARD_RESET_CYCLES = 16;
localparam int unsigned HARD_MIN_BURSTS = 2;

function automatic bit alu_busy();
  return dut.u_alu.u_vseq.u_regs.status_word[1];
endfunction

task automatic hook_configure();
endtask

task automatic hook_before_release();
endtask

// The first run is cut by the reset and its effects are discarded. The
// second run starts from the reloaded memories and is checked against the
// model as in top_alu_ops.
task automatic hook_running();
  logic            [31:0] data;
  logic            [31:0] glb_ctrl;
  logic            [ 1:0] resp;
  int unsigned            aborts;
  int unsigned            bursts;
  bit                     alu_was_busy;
  longint unsigned        reset_cycle;
  longint unsigned        first_cycle;
  string                  path;

  // A host list on bank 4 beside the program's ALU operations
  @(posedge clk iff dut.alu_vq.push);
  host.write(HARD_XBAR_OWN_CMD, HARD_CLAIM_BANK4);
  host.write(HARD_DMA_HEAD, HARD_HOST_LIST);
  host.write(HARD_DMA_CTRL, HARD_START);

  // Bursts in flight under backpressure, the ALU cluster busy and a host
  // read open. VSEQ_STATUS.BUSY is watched inside, because a host read of it
  // would take the read channel.
  do @(posedge clk); while (!((sysmem.outstanding_reads() >= HARD_MIN_BURSTS) && alu_busy()));
  poll_hold = 1'b1;
  aborts = host.abort_count;
  fork
    host.try_read(HARD_VSEQ_STATUS, data, resp);
  join_none
  @(posedge clk iff s_axil_arvalid);
  reset_cycle = cycle + 3;
  first_cycle = reset_cycle + HARD_RESET_CYCLES;

  // Accesses presented in the first cycle after the reset
  fork
    begin
      clkrst.wait_until_cycle(reset_cycle - 1);
      bursts = sysmem.outstanding_reads() + sysmem.outstanding_writes();
      alu_was_busy = alu_busy();
      clkrst.reset_at(reset_cycle, HARD_RESET_CYCLES);
    end
    host.write_at(first_cycle, HARD_DMA_HEAD, HARD_FIRST_HEAD);
    host.read_at(first_cycle, HOST_GLB_CTRL, glb_ctrl);
  join

  if (host.abort_count == aborts) note_error("the host read ended before the hard reset");
  $display(
      "hard reset in cycles %0d to %0d with %0d bursts outstanding and the ALU cluster busy %b",
      reset_cycle, first_cycle - 1, bursts, alu_was_busy);
  if (bursts < HARD_MIN_BURSTS)
    note_error($sformatf("%0d bursts outstanding at the reset", bursts));
  if (!alu_was_busy) note_error("the ALU cluster was idle at the reset");
  if (glb_ctrl !== 32'(1) << CTRL_CORE_RST) begin
    note_error($sformatf("GLB_CTRL 0x%h in the first cycle after the hard reset", glb_ctrl));
  end

  // Reset values
  host.read_check(HARD_DMA_HEAD, HARD_FIRST_HEAD);
  host.read_check(HARD_DMA_STATUS, 32'h0);
  host.read_check(HARD_DMA_DONE_COUNT, 32'h0);
  host.read_check(HARD_XBAR_OWN_TABLE, 32'h0);
  host.read_check(HARD_EVT_IRQ_STATUS, 32'h0);
  host.read_check(HOST_MBX_C2H_MSG0, 32'h0);
  host.read(HARD_VSEQ_STATUS, data, RESP_SLVERR);
  if (irq !== 1'b0) note_error("irq_o high after the hard reset");

  // Second run from reloaded memories
  sysmem.memory.delete();
  if ($value$plusargs("sysmem=%s", path)) sysmem.load(path);
  load_program();
  poll_hold = 1'b0;
  release_core();
  wait (program_done);
endtask

task automatic hook_after_end();
endtask
