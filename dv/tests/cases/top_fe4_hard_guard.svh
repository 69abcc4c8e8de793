// ============================================================================
// top_fe4_hard_guard.svh  One-cycle hard resets on a held guard and resampler
// ============================================================================

localparam logic [17:0] GUARD_XBAR_OWN_TABLE = 18'h2_2004;
localparam logic [17:0] GUARD_EVT_IRQ_STATUS = 18'h2_1000;
localparam logic [17:0] GUARD_DFE_CTRL       = 18'h2_7000;
localparam logic [17:0] GUARD_DFE_COUNT_LO   = 18'h2_7010;
localparam logic [17:0] GUARD_DFE_STATUS     = 18'h2_7018;
localparam logic [17:0] GUARD_DFE_STRIDE     = 18'h100;
localparam logic [31:0] GUARD_CTRL_RESET     = 32'h0000_0002;
localparam logic [31:0] GUARD_PRESET         = 32'h0000_5A5A;
localparam int unsigned GUARD_CHANNELS       = 4;
localparam int unsigned GUARD_RESAMPLER      = 1;
localparam int unsigned GUARD_LEAST_CYCLES   = 3;

// Interrupt held by the guard, the resampler of channel 1 busy, and the
// store logs to restart
logic guard_holds;
logic resampling;
event restart_logs;

assign guard_holds = dut.u_evt.u_trig.guard_hold !== '0;

if (HAS_DFE) begin : g_front_end
  assign resampling = dut.g_dfe.u_dfe.u_chan1.u_resamp.busy_o === 1'b1;

  always @(restart_logs) begin
    dut.g_dfe.u_dfe.u_chan0.u_dfe_trace.restart();
    dut.g_dfe.u_dfe.u_chan1.u_dfe_trace.restart();
    dut.g_dfe.u_dfe.u_chan2.u_dfe_trace.restart();
    dut.g_dfe.u_dfe.u_chan3.u_dfe_trace.restart();
  end
end else begin : g_no_front_end
  assign resampling = 1'b0;
end

task automatic hook_configure();
endtask

task automatic hook_before_release();
endtask

// ============================================================================
// Reset on a held guard or a busy resampler
// ============================================================================

// Both states last many cycles, so the reset falls on the cycle after
// a few cycles of the state are seen, and the state is checked in it
task automatic reset_on_state(input bit on_guard);
  longint unsigned reset_cycle;
  longint unsigned first_cycle;
  logic            [31:0] ctrl;
  logic            [31:0] glb_ctrl;
  logic                   held;
  string                  what;

  what = on_guard ? "an interrupt held by the guard" : "a running resampler";
  poll_hold = 1'b1;
  wait (!host.read_busy);
  if (on_guard) repeat (GUARD_LEAST_CYCLES) @(negedge clk iff guard_holds);
  else repeat (GUARD_LEAST_CYCLES) @(negedge clk iff resampling);
  reset_cycle = cycle + 1;
  first_cycle = reset_cycle + 1;

  fork
    clkrst.reset_at(reset_cycle, 1);
    begin
      clkrst.wait_until_cycle(reset_cycle + 1);
      held = on_guard ? guard_holds : resampling;
    end
    host.write_at(first_cycle, GUARD_DFE_COUNT_LO + GUARD_DFE_STRIDE * GUARD_RESAMPLER,
                  GUARD_PRESET);
    host.read_at(first_cycle, GUARD_DFE_CTRL + GUARD_DFE_STRIDE * GUARD_RESAMPLER, ctrl);
  join
  $display("hard reset in cycle %0d on %s", reset_cycle, what);
  if (!held) note_error($sformatf("no %s in reset cycle %0d", what, reset_cycle));

  // Reset values, and the preset taken in the first cycle
  if (ctrl !== GUARD_CTRL_RESET) begin
    note_error($sformatf("DFE_CTRL 0x%h in the first cycle after the hard reset", ctrl));
  end
  host.read(HOST_GLB_CTRL, glb_ctrl);
  if (glb_ctrl !== 32'(1) << CTRL_CORE_RST) begin
    note_error($sformatf("GLB_CTRL 0x%h after the hard reset", glb_ctrl));
  end
  host.read_check(GUARD_DFE_COUNT_LO + GUARD_DFE_STRIDE * GUARD_RESAMPLER, GUARD_PRESET);
  host.read_check(GUARD_XBAR_OWN_TABLE, 32'h0);
  host.read_check(GUARD_EVT_IRQ_STATUS, 32'h0);
  host.read_check(HOST_MBX_C2H_MSG0, 32'h0);
  for (int unsigned channel = 0; channel < GUARD_CHANNELS; channel++) begin
    host.read_check(GUARD_DFE_STATUS + GUARD_DFE_STRIDE * 18'(channel), 32'h0);
  end
  if (irq !== 1'b0) note_error("irq_o high after the hard reset");
  if (guard_holds) note_error("guard holds the interrupt after the hard reset");
endtask

// ============================================================================
// Run again
// ============================================================================

// The schedules count controller cycles from the core release, so every run
// starts them again and the last run is the model's run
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
  reset_on_state(1'b0);
  restart_run();
  reset_on_state(1'b1);
  restart_run();
  wait (program_done);
endtask

task automatic hook_after_end();
endtask
