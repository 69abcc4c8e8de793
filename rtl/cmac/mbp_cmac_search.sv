// ============================================================================
// mbp_cmac_search.sv  SEARCH lane maximum and running maximum
// ============================================================================

module mbp_cmac_search
  import mbp_pkg::*;
  import mbp_cmac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 3 magnitudes of one step
    input logic                            valid_i,
    input logic                            first_i,
    input logic                            last_i,
    input logic [  INDEX_W-1:0]            index_i,
    // Lane 0 is active in every step
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAC_LANES-1:0]            mask_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MAC_LANES-1:0][MAG_W-1:0] magnitude_i,

    // Stage 4 push of the final maximum, in the retire cycle
    input  logic  push_allow_i,
    output logic  push_o,
    output peak_t peak_o
);

  // ==========================================================================
  // Stage 3 lane maximum
  // ==========================================================================

  // A later value replaces an earlier one only when strictly greater, so the
  // earliest index wins a tie
  function automatic peak_t pick(input peak_t early, input peak_t late);
    return (late.magnitude > early.magnitude) ? late : early;
  endfunction

  // Every lane pair is compared at once, so that one compare sits on the
  // path. Lane l wins when it is above every earlier active lane and at least
  // as large as every later one.
  peak_t                                lane_peak [MAC_LANES];
  logic  [MAC_LANES-1:0][MAC_LANES-1:0] beats;
  logic  [MAC_LANES-1:0]                wins;
  peak_t                                step_peak;

  always_comb begin
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      lane_peak[l].magnitude = magnitude_i[l];
      lane_peak[l].index     = index_i + INDEX_W'(l);
      for (int unsigned m = 0; m < MAC_LANES; m++) begin
        beats[l][m] = (m < l) ? (magnitude_i[l] > magnitude_i[m]) :
                                (magnitude_i[l] >= magnitude_i[m]);
      end
    end

    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      wins[l] = (l == 0) || mask_i[l];
      for (int unsigned m = 1; m < MAC_LANES; m++) begin
        if ((m != l) && mask_i[m] && !beats[l][m]) wins[l] = 1'b0;
      end
      if ((l != 0) && !beats[l][0]) wins[l] = 1'b0;
    end

    step_peak = '0;
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      if (wins[l]) step_peak = step_peak | lane_peak[l];
    end
  end

  logic  cand_valid_q;
  logic  cand_first_q;
  logic  cand_last_q;
  peak_t cand_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_first_q <= 1'b0;
      cand_last_q  <= 1'b0;
    end else begin
      cand_valid_q <= valid_i;
      cand_first_q <= valid_i && first_i;
      cand_last_q  <= valid_i && last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) cand_q <= step_peak;
  end

  // ==========================================================================
  // Stage 4 running maximum
  // ==========================================================================
  peak_t running_q;
  peak_t running_base;
  peak_t running_next;

  // Every SEARCH starts from maximum 0 at index 0
  assign running_base = cand_first_q ? '0 : running_q;
  assign running_next = pick(running_base, cand_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= '0;
    end else if (cand_valid_q) begin
      running_q <= running_next;
    end
  end

  assign push_o = cand_last_q && push_allow_i;
  assign peak_o = running_next;

endmodule
