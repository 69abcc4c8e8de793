// ============================================================================
// mbp_dfe_share_sva.sv  Shared-bank store order of the front-end channels
// ============================================================================

module mbp_dfe_share_sva
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests of the channels' oldest outputs
    input logic [NUM_CHANNELS-1:0]             request_i,
    input logic [NUM_CHANNELS-1:0][BANK_W-1:0] request_bank_i,

    // Steps at the crossbar ports
    input logic [NUM_CHANNELS-1:0]             req_i,
    input logic [NUM_CHANNELS-1:0][BANK_W-1:0] bank_i
);

  // ==========================================================================
  // Banks taken by lower channels
  // ==========================================================================
  logic [NUM_CHANNELS-1:0] lower_took;
  logic [NUM_CHANNELS-1:0] lower_shares;

  always_comb begin
    lower_took   = '0;
    lower_shares = '0;
    for (int c = 1; c < NUM_CHANNELS; c++) begin
      for (int lower = 0; lower < c; lower++) begin
        if (req_i[lower] && (bank_i[lower] == request_bank_i[c])) begin
          lower_took[c] = 1'b1;
        end
        if (req_i[lower] && req_i[c] && (bank_i[lower] == bank_i[c])) begin
          lower_shares[c] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Store order
  // ==========================================================================
  one_store_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lower_shares == '0)
  else $error("dfe: two channels step into one bank, channels %b", lower_shares);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_order
    lower_channel_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_i[c] == (request_i[c] && !lower_took[c]))
    else
      $error(
          "dfe: channel %0d step %0b, request %0b, lower channel on bank %0d %0b",
          c,
          req_i[c],
          request_i[c],
          request_bank_i[c],
          lower_took[c]
      );
  end

endmodule
