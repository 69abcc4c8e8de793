// ============================================================================
// top_fe4_hard_reset.svh  One-cycle hard resets on front-end store cycles
// ============================================================================

localparam logic [17:0] FE_HARD_XBAR_OWN_TABLE = 18'h2_2004;
localparam logic [17:0] FE_HARD_EVT_IRQ_STATUS = 18'h2_1000;
localparam logic [17:0] FE_HARD_DFE_CTRL       = 18'h2_7000;
localparam logic [17:0] FE_HARD_DFE_COUNT_LO   = 18'h2_7010;
localparam logic [17:0] FE_HARD_DFE_STATUS     = 18'h2_7018;
localparam logic [17:0] FE_HARD_DFE_STRIDE     = 18'h100;
localparam logic [31:0] FE_HARD_CTRL_RESET     = 32'h0000_0002;
localparam logic [31:0] FE_HARD_PRESET         = 32'h0000_A5A5;
localparam int unsigned FE_HARD_CHANNELS       = 4;
localparam int unsigned FE_HARD_LEAST_STORES   = 64;
localparam int unsigned FE_HARD_SAMPLE_PERIOD  = 6;

// Step of each channel into its bank, and the store logs to restart
logic [FE_HARD_CHANNELS-1:0] store_step;
event                        restart_logs;

if (HAS_DFE) begin : g_front_end
  assign store_step = {
    dut.g_dfe.u_dfe.u_chan3.present,
    dut.g_dfe.u_dfe.u_chan2.present,
    dut.g_dfe.u_dfe.u_chan1.present,
    dut.g_dfe.u_dfe.u_chan0.present
  };

  always @(restart_logs) begin
    dut.g_dfe.u_dfe.u_chan0.u_dfe_trace.restart();
    dut.g_dfe.u_dfe.u_chan1.u_dfe_trace.restart();
    dut.g_dfe.u_dfe.u_chan2.u_dfe_trace.restart();
    dut.g_dfe.u_dfe.u_chan3.u_dfe_trace.restart();
  end
end else begin : g_no_front_end
  assign store_step = '0;
end

task automatic hook_configure();
endtask

task automatic hook_before_release();
endtask

// ============================================================================
// Reset on a store cycle
// ============================================================================

// Reset is low for exactly the cycle in which the channel presents a store
// step, while every channel stores at 61.44 Msps into its own FE bank
task automatic reset_on_store(input int unsigned channel);
  longint unsigned previous;
  longint unsigned last;
  longint unsigned reset_cycle;
  longint unsigned first_cycle;
  logic            [17:0] channel_base;
  logic            [31:0] ctrl;
  logic            [31:0] glb_ctrl;
  logic            [FE_HARD_CHANNELS-1:0] stepping;

  channel_base = FE_HARD_DFE_STRIDE * 18'(channel);
  repeat (FE_HARD_LEAST_STORES) @(posedge clk iff store_step[channel]);
  previous = cycle;
  @(posedge clk iff store_step[channel]);
  last = cycle;
  if (last - previous != FE_HARD_SAMPLE_PERIOD) begin
    note_error($sformatf("channel %0d stores %0d cycles apart", channel, last - previous));
  end

  // The poll keeps off the read channel for the access in the first cycle
  poll_hold = 1'b1;
  wait (!host.read_busy);
  reset_cycle = last + 4 * FE_HARD_SAMPLE_PERIOD;
  first_cycle = reset_cycle + 1;

  fork
    clkrst.reset_at(reset_cycle, 1);
    begin
      clkrst.wait_until_cycle(reset_cycle + 1);
      stepping = store_step;
    end
    host.write_at(first_cycle, FE_HARD_DFE_COUNT_LO + channel_base, FE_HARD_PRESET);
    host.read_at(first_cycle, FE_HARD_DFE_CTRL + channel_base, ctrl);
  join
  $display("hard reset in cycle %0d on a store of channel %0d, steps %b", reset_cycle, channel,
           stepping);
  if (!stepping[channel]) begin
    note_error($sformatf("channel %0d presented no step in reset cycle %0d", channel, reset_cycle));
  end

  // Reset values, and the preset taken in the first cycle
  if (ctrl !== FE_HARD_CTRL_RESET) begin
    note_error($sformatf("DFE_CTRL 0x%h in the first cycle after the hard reset", ctrl));
  end
  host.read(HOST_GLB_CTRL, glb_ctrl);
  if (glb_ctrl !== 32'(1) << CTRL_CORE_RST) begin
    note_error($sformatf("GLB_CTRL 0x%h after the hard reset", glb_ctrl));
  end
  host.read_check(FE_HARD_DFE_COUNT_LO + channel_base, FE_HARD_PRESET);
  host.read_check(FE_HARD_XBAR_OWN_TABLE, 32'h0);
  host.read_check(FE_HARD_EVT_IRQ_STATUS, 32'h0);
  host.read_check(HOST_MBX_C2H_MSG0, 32'h0);
  for (int unsigned other = 0; other < FE_HARD_CHANNELS; other++) begin
    host.read_check(FE_HARD_DFE_STATUS + FE_HARD_DFE_STRIDE * 18'(other), 32'h0);
  end
  if (irq !== 1'b0) note_error("irq_o high after the hard reset");
endtask

// ============================================================================
// Run again
// ============================================================================

// The run starts from the beginning of the schedules, which count controller
// cycles from the core release, so the last run is the model's run
task automatic restart_run();
  string path;

  if (antenna_log != 0) begin
    $fclose(antenna_log);
    antenna_log = 0;
  end
  if ($value$plusargs("ant_log=%s", path)) antenna_log = $fopen(path, "w");
  ant0.schedule_cycle.delete();
  ant0.schedule_word.delete();
  ant1.schedule_cycle.delete();
  ant1.schedule_word.delete();
  ant2.schedule_cycle.delete();
  ant2.schedule_word.delete();
  ant3.schedule_cycle.delete();
  ant3.schedule_word.delete();
  if ($value$plusargs("ant0_schedule=%s", path)) ant0.load_schedule(path, antenna_log);
  if ($value$plusargs("ant1_schedule=%s", path)) ant1.load_schedule(path, antenna_log);
  if ($value$plusargs("ant2_schedule=%s", path)) ant2.load_schedule(path, antenna_log);
  if ($value$plusargs("ant3_schedule=%s", path)) ant3.load_schedule(path, antenna_log);
  ->restart_logs;

  load_program();
  poll_hold = 1'b0;
  release_core();
endtask

task automatic hook_running();
  for (int unsigned channel = 0; channel < FE_HARD_CHANNELS; channel++) begin
    reset_on_store(channel);
    restart_run();
  end
  wait (program_done);
endtask

task automatic hook_after_end();
endtask
