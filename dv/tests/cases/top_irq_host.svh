// ============================================================================
// top_irq_host.svh  Host side of the irq_o test
// ============================================================================

localparam logic [17:0] IRQ_EVT_STATUS = 18'h2_1000;
localparam logic [17:0] IRQ_EVT_EN_HOST = 18'h2_1004;
localparam logic [17:0] IRQ_MBX_H2C_BELL = 18'h2_8020;
localparam logic [17:0] IRQ_MBX_C2H_MSG1 = 18'h2_8014;
localparam logic [31:0] IRQ_TRIG_STALE = 32'h100;
localparam logic [31:0] IRQ_H2C_BELL = 32'h200;
localparam logic [31:0] IRQ_HANDOVER = 32'h55;
localparam int unsigned IRQ_TIMEOUT = 200;
localparam int unsigned IRQ_QUIET = 60;

`include "irq_edge_log.svh"

// ==========================================================================
// Timed host writes
// ==========================================================================

// A host write made on the bus in cycle m shows on irq_o from m+2. The bus
// cycle lies between the last of the AW and W handshakes and the B
// handshake, so the edge must fall in that window moved by 2.
task automatic write_expect_edge(input string what, input logic [17:0] addr, input logic [31:0] data,
                                 input bit rise);
  longint unsigned first;
  longint unsigned last;
  longint unsigned seen;
  irq_monitor.clear_records();
  host.write(addr, data);
  first = (host.last_aw_cycle > host.last_w_cycle ? host.last_aw_cycle : host.last_w_cycle) + 2;
  last = host.last_b_cycle + 2;
  if (rise) irq_monitor.wait_for_irq(IRQ_TIMEOUT);
  else irq_monitor.wait_for_irq_low(IRQ_TIMEOUT);
  if (rise && irq_monitor.rise_cycles.size() == 0 || !rise && irq_monitor.fall_cycles.size() == 0) begin
    note_error($sformatf("%s: irq_o did not %s", what, rise ? "rise" : "fall"));
    return;
  end
  seen = rise ? irq_monitor.rise_cycles[0] : irq_monitor.fall_cycles[0];
  if (seen < first || seen > last) begin
    note_error($sformatf("%s: irq_o %s in cycle %0d, expected %0d to %0d", what, rise ? "rose" : "fell",
                         seen, first, last));
  end else begin
    $display("%s: irq_o %s in cycle %0d, window %0d to %0d", what, rise ? "rose" : "fell", seen, first,
             last);
  end
endtask

task automatic read_status_bit(input string what, input logic [31:0] bit_mask, input bit expected);
  logic [31:0] data;
  host.read(IRQ_EVT_STATUS, data);
  if (((data & bit_mask) != 0) !== expected) begin
    note_error($sformatf("%s: EVT_IRQ_STATUS 0x%h, bit 0x%h expected %0d", what, data, bit_mask, expected));
  end
endtask

// ==========================================================================
// Hooks
// ==========================================================================

task automatic hook_configure();
  open_irq_log();
endtask

task automatic hook_before_release();
endtask

// The controller's own part is compared with the model through the edge
// log. From the hand-over on, the host clears and masks the line.
task automatic hook_running();
  logic [31:0] data;
  do host.read(IRQ_MBX_C2H_MSG1, data); while (data !== IRQ_HANDOVER);
  if (irq !== 1'b1) note_error("irq_o low at the hand-over with TRIG_STALE set and enabled");
  read_status_bit("hand-over", IRQ_TRIG_STALE, 1'b1);

  // Clear through the host
  write_expect_edge("TRIG_STALE clear", IRQ_EVT_STATUS, IRQ_TRIG_STALE, 1'b0);
  if (irq_log != 0) $fwrite(irq_log, "host %0d\n", core_cycle_of(host.last_aw_cycle));
  irq_monitor.expect_no_irq(IRQ_QUIET);
  read_status_bit("after the clear", IRQ_TRIG_STALE, 1'b0);

  // Doorbell from the host, enabled by the controller before the hand-over
  write_expect_edge("H2C_BELL", IRQ_MBX_H2C_BELL, 32'h1, 1'b1);
  read_status_bit("doorbell", IRQ_H2C_BELL, 1'b1);

  // Mask, unmask and clear
  write_expect_edge("mask", IRQ_EVT_EN_HOST, 32'h0, 1'b0);
  irq_monitor.expect_no_irq(IRQ_QUIET);
  write_expect_edge("unmask", IRQ_EVT_EN_HOST, IRQ_H2C_BELL, 1'b1);
  write_expect_edge("H2C_BELL clear", IRQ_EVT_STATUS, IRQ_H2C_BELL, 1'b0);
  read_status_bit("after the doorbell clear", IRQ_H2C_BELL, 1'b0);

  // Every enable with nothing pending
  host.write(IRQ_EVT_EN_HOST, 32'hFFF);
  irq_monitor.expect_no_irq(IRQ_QUIET);
  host.write(IRQ_EVT_EN_HOST, 32'h0);
  wait (program_done);
endtask

task automatic hook_after_end();
  close_irq_log();
endtask
