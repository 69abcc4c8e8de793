// ============================================================================
// mbp_tb_handshake_checker.sv  Valid and ready rules of one channel
// ============================================================================

module mbp_tb_handshake_checker #(
    parameter int unsigned WIDTH          = 1,
    parameter string       NAME           = "channel",
    // Set where the block under test drives the signal
    parameter bit          VALID_FROM_DUT = 1'b0,
    parameter bit          READY_FROM_DUT = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [WIDTH-1:0] payload_i
);

  // ==========================================================================
  // Handshake
  // ==========================================================================
  // A transfer waiting in a reset cycle is dropped, even for one cycle
  valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && valid_i && !ready_i |=> valid_i)
  else mbp_tb_pkg::note_error($sformatf("%m: %s valid dropped before ready", NAME));

  payload_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && valid_i && !ready_i |=> $stable(
      payload_i
  ))
  else mbp_tb_pkg::note_error($sformatf("%m: %s payload changed while waiting", NAME));

  control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_i, ready_i}))
  else mbp_tb_pkg::note_error($sformatf("%m: %s valid or ready unknown", NAME));

  payload_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(payload_i))
  else mbp_tb_pkg::note_error($sformatf("%m: %s payload unknown while valid", NAME));

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset is synchronous, so the outputs of the block are low from the cycle
  // after the first reset edge. Valid stays low in the first cycle out of reset
  // because no state has yet left reset. The properties start at a reset
  // edge rather than use $past, whose value before the first edge is the
  // reset level and would judge the power-up state.
  if (VALID_FROM_DUT) begin : g_valid_reset
    valid_low_in_reset :
    assert property (@(posedge clk_i) !rst_ni |=> !valid_i)
    else mbp_tb_pkg::note_error($sformatf("%m: %s valid %b in reset", NAME, $sampled(valid_i)));
  end

  if (READY_FROM_DUT) begin : g_ready_reset
    ready_low_in_reset :
    assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !ready_i)
    else mbp_tb_pkg::note_error($sformatf("%m: %s ready %b in reset", NAME, $sampled(ready_i)));
  end

endmodule
