// ============================================================================
// top_xbar_take.svh  Steps of a taken bank's old and new owner
// ============================================================================

int unsigned take_collisions = 0;
int unsigned take_needed = 1;

// Count the cycles in which a port of the bank's owner in effect enters it
// beside a lower-numbered port of another owner. The stimulus must reach
// +take_collisions, or the test does not show the hand-over it is built for.

task automatic watch_take_collisions();
  forever begin
    @(posedge clk);
    if (!mbp_tb_pkg::core_running) continue;
    for (int bank = 0; bank < mbp_pkg::NUM_BANKS; bank++) begin
      mbp_pkg::owner_e owner;
      int first_other;
      int first_holder;
      string ports;

      owner = dut.u_xbar.owner[bank];
      first_other = -1;
      first_holder = -1;
      ports = "";
      for (int port = 0; port < mbp_pkg::NUM_PORTS; port++) begin
        if (dut.u_xbar.in_req_q[port] !== 1'b1 || dut.u_xbar.in_select_q[port][bank] !== 1'b1) continue;
        ports = $sformatf("%s %0d", ports, port);
        if (mbp_xbar_pkg::PORT_OWNER[port] == owner) begin
          if (first_holder < 0) first_holder = port;
        end else if (first_other < 0) begin
          first_other = port;
        end
      end

      if (first_holder >= 0 && first_other >= 0 && first_other < first_holder) begin
        take_collisions++;
        $display("take: cycle %0d bank %0d owner %s, ports%s enter", mbp_tb_pkg::core_count, bank,
                 owner.name(), ports);
      end
    end
  end
endtask

// ==========================================================================
// Hooks
// ==========================================================================

task automatic hook_configure();
  void'($value$plusargs("take_collisions=%d", take_needed));
  fork
    watch_take_collisions();
  join_none
endtask

task automatic hook_before_release();
endtask

task automatic hook_running();
  wait (program_done);
endtask

task automatic hook_after_end();
  $display("take: %0d cycles with the owner's step beside a lower port of another owner",
           take_collisions);
  if (take_collisions < take_needed) begin
    note_error($sformatf("take: %0d collisions of old and new owner, the stimulus needs %0d",
                         take_collisions, take_needed));
  end
endtask
