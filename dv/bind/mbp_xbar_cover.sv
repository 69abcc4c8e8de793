// ============================================================================
// mbp_xbar_cover.sv  Test plan cover points of bank ownership
// ============================================================================

module mbp_xbar_cover
  import mbp_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  command_i,
    input logic                                  command_ok_i,
    input logic   [   BANK_W-1:0]                command_bank_i,
    input owner_e [NUM_BANKS-1:0]                owner_i,
    input logic   [NUM_BANKS-1:0]                bank_req_i,
    input logic   [NUM_BANKS-1:0]                bank_rvalid_i,
    input logic   [NUM_PORTS-1:0]                live_i,
    input logic   [NUM_PORTS-1:0][NUM_BANKS-1:0] select_i,
    input logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] grant_i
);

  // ==========================================================================
  // History
  // ==========================================================================
  owner_e [NUM_BANKS-1:0] owner_q;
  logic   [NUM_BANKS-1:0] changed;
  logic                   accepted_q;
  logic   [   BANK_W-1:0] accepted_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
    end else begin
      accepted_q <= command_i && command_ok_i;
    end
    owner_q         <= owner_i;
    accepted_bank_q <= command_bank_i;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_changed
    assign changed[b] = owner_i[b] != owner_q[b];
  end

  // Bank granted above a lower-numbered port that enters it too
  logic [NUM_BANKS-1:0] passed_over;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_passed
    logic [NUM_PORTS-1:0] entering;

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
      assign entering[i] = live_i[i] && select_i[i][b];
    end

    assign passed_over[b] = |(entering & (grant_i[b] - NUM_PORTS'(1))) && |grant_i[b];
  end

  // ==========================================================================
  // Ownership commands
  // ==========================================================================
  cover_own_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      command_i && accepted_q && command_bank_i == accepted_bank_q);

  cover_step_at_handover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(changed & bank_req_i));

  // Read data of the old owner returns in the first cycle of the new one
  cover_reconnect_draining :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(changed & bank_rvalid_i));

  // ==========================================================================
  // Collisions
  // ==========================================================================

  // A lower port is passed over in the first cycle of a new owner
  cover_collision_at_handover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(changed & passed_over));

endmodule
