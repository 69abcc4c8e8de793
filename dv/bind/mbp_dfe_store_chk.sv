// ============================================================================
// mbp_dfe_store_chk.sv  Front-end shared-bank store order assertions
// ============================================================================

module mbp_dfe_store_chk
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Channel reset
    input logic [NUM_CHANNELS-1:0] in_reset,

    // Store requests and the steps presented
    input logic [NUM_CHANNELS-1:0]             request,
    input logic [NUM_CHANNELS-1:0][BANK_W-1:0] request_bank,
    input logic [NUM_CHANNELS-1:0]             step,
    input logic [NUM_CHANNELS-1:0][BANK_W-1:0] step_bank
);

  // ==========================================================================
  // Steps per bank
  // ==========================================================================
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    step_is_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step[c] |-> request[c] && (step_bank[c] == request_bank[c]))
    else mbp_tb_pkg::note_error($sformatf("%m: channel %0d stepped without a request", c));

    no_step_in_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni) step[c] |-> !in_reset[c])
    else mbp_tb_pkg::note_error($sformatf("%m: channel %0d stepped in its reset", c));

    for (genvar other = c + 1; other < NUM_CHANNELS; other++) begin : g_other
      one_step_per_bank :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(step[c] && step[other] && (step_bank[c] == step_bank[other])))
      else
        mbp_tb_pkg::note_error(
            $sformatf(
            "%m: channels %0d and %0d stepped into bank %0d", c, other, $sampled(step_bank[c])));
    end
  end

  // ==========================================================================
  // Lowest channel first
  // ==========================================================================

  // A request that is not stepped waits for a lower channel on its bank, and
  // a step never passes a lower request on its bank
  logic [NUM_CHANNELS-1:0] lower_on_bank;

  always_comb begin
    lower_on_bank = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int lower = 0; lower < c; lower++) begin
        if (request[lower] && (request_bank[lower] == request_bank[c])) begin
          lower_on_bank[c] = 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_order
    wait_for_lower :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request[c] && !step[c] |-> lower_on_bank[c])
    else mbp_tb_pkg::note_error($sformatf("%m: channel %0d held back without a lower request", c));

    lower_goes_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) step[c] |-> !lower_on_bank[c])
    else mbp_tb_pkg::note_error($sformatf("%m: channel %0d stepped ahead of a lower request", c));
  end

endmodule

bind mbp_dfe mbp_dfe_store_chk u_dfe_store_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_reset    ({cfg[3].reset, cfg[2].reset, cfg[1].reset, cfg[0].reset}),
    .request     (request),
    .request_bank(request_bank),
    .step        ({port3.req, port2.req, port1.req, port0.req}),
    .step_bank   ({port3.bank, port2.bank, port1.bank, port0.bank})
);
