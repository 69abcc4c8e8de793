// ============================================================================
// mbp_mem_agen.sv  Stream address generator of one bank
// ============================================================================

module mbp_mem_agen
  import mbp_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       step_i,
    input  logic                                       open_i,
    input  stream_desc_t                               desc_i,
    input  logic         [          2:0]               count_i,
    output logic         [SUBBLOCKS-1:0][OFFSET_W-1:0] offset_o
);

  // Signed sums cover base + 4 x stride for any 12-bit stride
  localparam int unsigned SUM_W = OFFSET_W + 3;
  localparam int unsigned REV_W = 16;

  typedef logic signed [SUM_W-1:0] sum_t;

  // ==========================================================================
  // Stream state
  // ==========================================================================
  logic   [OFFSET_W-1:0] offset_q;
  logic   [STRIDE_W-1:0] stride_q;
  sum_t                  triple_q;
  amode_e                mode_q;
  logic   [OFFSET_W-1:0] cbase_q;
  logic   [  CLEN_W-1:0] cend_q;
  logic   [  CLEN_W-1:0] clen_q;
  logic   [  SPAN_W-1:0] span_q;
  logic   [  VLEN_W-1:0] index_q;

  // ==========================================================================
  // Step operands
  // ==========================================================================
  logic   [OFFSET_W-1:0] base;
  sum_t                  stride;
  sum_t                  triple;
  amode_e                mode;
  sum_t                  cbase;
  sum_t                  cend;
  sum_t                  clen;

  always_comb begin
    if (open_i) begin
      base   = desc_i.offset;
      stride = SUM_W'($signed(desc_i.stride));
      mode   = desc_i.mode;
      cbase  = SUM_W'(desc_i.cbase);
      cend   = SUM_W'(desc_i.cbase) + SUM_W'(desc_i.clen);
      clen   = SUM_W'(desc_i.clen);
    end else begin
      base   = offset_q;
      stride = SUM_W'($signed(stride_q));
      mode   = mode_q;
      cbase  = SUM_W'(cbase_q);
      cend   = SUM_W'(cend_q);
      clen   = SUM_W'(clen_q);
    end
  end

  assign triple = open_i ? stride + (stride <<< 1) : triple_q;

  // ==========================================================================
  // Element offsets 1 to 4
  // ==========================================================================
  sum_t                increment[1:SUBBLOCKS];
  logic [OFFSET_W-1:0] element  [1:SUBBLOCKS];

  assign increment[1] = stride;
  assign increment[2] = stride <<< 1;
  assign increment[3] = triple;
  assign increment[4] = stride <<< 2;

  // The circular rules keep 4 x abs(stride) <= len, so one compare and one
  // correction per element bring the sum back into the buffer.
  for (genvar k = 1; k <= SUBBLOCKS; k++) begin : g_element
    sum_t                sum;
    logic [OFFSET_W-1:0] above;
    logic [OFFSET_W-1:0] below;

    assign sum   = SUM_W'(base) + increment[k];
    assign above = OFFSET_W'(sum - clen);
    assign below = OFFSET_W'(sum + clen);

    always_comb begin
      element[k] = sum[OFFSET_W-1:0];
      if (mode == AMODE_CIRC) begin
        if (sum >= cend) begin
          element[k] = above;
        end else if (sum < cbase) begin
          element[k] = below;
        end
      end
    end
  end

  // ==========================================================================
  // Bit-reversed element
  // ==========================================================================
  logic [   REV_W-1:0] index_wide;
  logic [   REV_W-1:0] reversed;
  logic [   REV_W-1:0] low_mask;
  logic [OFFSET_W-1:0] rev_offset;
  logic [OFFSET_W-1:0] element_zero;

  assign index_wide = REV_W'(index_q);
  assign reversed = {<<{index_wide}};
  assign low_mask = ~({REV_W{1'b1}} << span_q);
  assign rev_offset = OFFSET_W'((index_wide & ~low_mask)
                             | ((reversed >> (5'(REV_W) - 5'(span_q))) & low_mask));

  assign element_zero = (!open_i && mode_q == AMODE_BITREV) ? base + rev_offset : base;

  assign offset_o[0] = element_zero;
  for (genvar k = 1; k < SUBBLOCKS; k++) begin : g_out
    assign offset_o[k] = element[k];
  end

  // ==========================================================================
  // Advance
  // ==========================================================================
  logic [OFFSET_W-1:0] next_offset;

  always_comb begin
    unique case (count_i)
      3'd2:    next_offset = element[2];
      3'd3:    next_offset = element[3];
      3'd4:    next_offset = element[4];
      default: next_offset = element[1];
    endcase
    if (mode == AMODE_BITREV) begin
      next_offset = base;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offset_q <= '0;
      stride_q <= '0;
      triple_q <= '0;
      mode_q   <= AMODE_LINEAR;
      cbase_q  <= '0;
      cend_q   <= '0;
      clen_q   <= '0;
      span_q   <= '0;
      index_q  <= '0;
    end else if (step_i) begin
      offset_q <= next_offset;
      triple_q <= triple;
      if (open_i) begin
        stride_q <= desc_i.stride;
        mode_q   <= desc_i.mode;
        cbase_q  <= desc_i.cbase;
        cend_q   <= CLEN_W'(cend);
        clen_q   <= desc_i.clen;
        span_q   <= desc_i.span;
        index_q  <= VLEN_W'(count_i);
      end else begin
        index_q <= index_q + VLEN_W'(count_i);
      end
    end
  end

endmodule
