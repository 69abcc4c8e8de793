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

  // Sums are exact under the circular rules. A linear stream keeps only the
  // low 12 bits, which an overflow of the sum leaves intact.
  localparam int unsigned SUM_W = OFFSET_W + 3;
  localparam int unsigned LANE_W = $clog2(SUBBLOCKS);
  localparam int unsigned UPPER_W = OFFSET_W - LANE_W;
  localparam int unsigned REV_W = 16;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [UPPER_W-1:0] upper_t;

  typedef struct packed {
    sum_t partial;
    sum_t carry;
  } pair_t;

  // Carry-save addition of one more operand. The carry in fills the free
  // low carry bit, which gives a subtraction its +1 without a carry chain.
  function automatic pair_t compress(input pair_t pair, input sum_t operand, input logic carry_in);
    pair_t result;
    result.partial = pair.partial ^ pair.carry ^ operand;
    result.carry = ((pair.partial & pair.carry) | (pair.partial & operand) | (pair.carry & operand)) <<< 1;
    result.carry[0] = carry_in;
    return result;
  endfunction

  function automatic sum_t resolve(input pair_t pair);
    return pair.partial + pair.carry;
  endfunction

  // Offset of element index of a bit-reversed stream from its start
  function automatic offset_t reverse_low(input logic [VLEN_W-1:0] index,
                                          input logic [SPAN_W-1:0] span);
    logic [REV_W-1:0] wide;
    logic [REV_W-1:0] reversed;
    logic [REV_W-1:0] low_mask;
    wide     = REV_W'(index);
    reversed = {<<{wide}};
    low_mask = ~({REV_W{1'b1}} << span);
    return OFFSET_W'((wide & ~low_mask) | ((reversed >> (5'(REV_W) - 5'(span))) & low_mask));
  endfunction

  // Offset of element index of a paired stream. Runs of two samples take
  // turns at o and o + J, so index bit 1 picks the run and the other bits
  // count samples within the runs.
  function automatic offset_t paired_at(input offset_t origin, input logic [VLEN_W-1:0] index,
                                        input logic [SPAN_W-1:0] log_jump);
    offset_t inside_run;
    offset_t jump;
    inside_run = OFFSET_W'({index[VLEN_W-1:2], index[0]});
    jump = index[1] ? OFFSET_W'(1) << log_jump : '0;
    return origin + inside_run + jump;
  endfunction

  // ==========================================================================
  // Stream state
  // ==========================================================================

  // window_q holds the elements of the last step and skip_q its count, so
  // the next step's elements are the window moved on by skip_q. Moving it
  // at the start of the next step keeps the bank cycle of an opening step
  // free of a second sum.
  offset_t [SUBBLOCKS-1:0] window_q;
  logic    [          2:0] skip_q;
  amode_e                  mode_q;
  logic                    falling_q;
  upper_t                  step_q;
  sum_t                    limit_q;
  upper_t                  turned_q;
  offset_t                 origin_q;
  logic    [   SPAN_W-1:0] span_q;
  logic    [   VLEN_W-1:0] index_q;
  offset_t [          1:0] paired_q;

  // ==========================================================================
  // Elements of an opening step
  // ==========================================================================

  // The wrap compares and the turned sum are formed beside the plain sum,
  // each with one carry chain, because this path ends at the macro address
  // pins. A circular stream crosses one end of its buffer only, and three
  // strides stay within one turn of len.
  offset_t [SUBBLOCKS-1:0] opened;
  logic                    open_falling;
  sum_t                    open_stride;
  sum_t                    open_turn;

  assign open_falling = desc_i.stride[STRIDE_W-1];
  assign open_stride  = SUM_W'($signed(desc_i.stride));
  assign open_turn    = SUM_W'(desc_i.clen) ^ {SUM_W{!open_falling}};
  assign opened[0]    = desc_i.offset;

  // An element crosses the buffer edge within four strides when it lies at
  // or past open_limit (rising) or below it (falling). open_turned is four
  // strides less one turn, in the upper offset bits.
  sum_t   open_edge;
  sum_t   open_limit;
  upper_t open_length;
  upper_t open_turned;

  assign open_edge = SUM_W'(desc_i.cbase) + (open_falling ? '0 : SUM_W'(desc_i.clen));
  assign open_limit = open_edge - (open_stride <<< 2);
  assign open_length = desc_i.clen[OFFSET_W-1:LANE_W];
  assign open_turned = open_falling ? desc_i.stride[UPPER_W-1:0] + open_length
                                    : desc_i.stride[UPPER_W-1:0] - open_length;

  for (genvar k = 1; k < SUBBLOCKS; k++) begin : g_open
    pair_t [              1:0] candidate;
    sum_t  [              1:0] sum;
    logic  [              1:0] in_buffer;
    logic  [       LANE_W-1:0] lane;
    logic  [OFFSET_W-1:LANE_W] upper;

    // k x stride as shifted copies
    assign candidate[0] = compress(
        '{partial: SUM_W'(desc_i.offset), carry: (k == 2) ? '0 : open_stride},
        (k >= 2) ? open_stride <<< 1 : '0,
        1'b0
    );
    assign candidate[1] = compress(candidate[0], open_turn, !open_falling);

    for (genvar m = 0; m < 2; m++) begin : g_turn
      sum_t from_cbase;

      assign sum[m] = resolve(candidate[m]);
      assign from_cbase = resolve(compress(candidate[m], ~SUM_W'(desc_i.cbase), 1'b1));
      assign in_buffer[m] = !from_cbase[SUM_W-1];
    end

    always_comb begin
      upper = sum[0][OFFSET_W-1:LANE_W];
      if (desc_i.mode == AMODE_CIRC && (open_falling ? !in_buffer[0] : in_buffer[1])) begin
        upper = sum[1][OFFSET_W-1:LANE_W];
      end
    end

    // Base and length are multiples of 4, so a turn keeps the sub-block
    assign lane      = LANE_W'(desc_i.offset) + LANE_W'(k * desc_i.stride);
    assign opened[k] = {upper, lane};
  end

  // A paired stream opens with o and o + 1, whatever its stride field holds
  offset_t [SUBBLOCKS-1:0] opened_any;

  always_comb begin
    opened_any = opened;
    if (desc_i.mode == AMODE_PAIRED) opened_any[1] = desc_i.offset + OFFSET_W'(1);
  end

  // ==========================================================================
  // Elements of a continued step
  // ==========================================================================

  // Four strides stay within one turn of len. Four strides in the upper
  // offset bits, the wrap bound and the turned step are registered when the
  // stream opens, so each element takes one compare and two sums in
  // parallel. Four strides and a turn keep the
  // sub-block, so the lane bits come straight from the window.
  offset_t [  SUBBLOCKS-1:0] ahead;
  offset_t [2*SUBBLOCKS-1:0] reach;
  offset_t [  SUBBLOCKS-1:0] continued;
  for (genvar k = 0; k < SUBBLOCKS; k++) begin : g_ahead
    sum_t   element;
    upper_t plain;
    upper_t turned;
    logic   wrap;

    assign element  = SUM_W'(window_q[k]);
    assign plain    = window_q[k][OFFSET_W-1:LANE_W] + step_q;
    assign turned   = window_q[k][OFFSET_W-1:LANE_W] + turned_q;
    assign wrap     = (mode_q == AMODE_CIRC) && (falling_q != (element >= limit_q));
    assign ahead[k] = {wrap ? turned : plain, window_q[k][LANE_W-1:0]};
  end

  assign reach = {ahead, window_q};

  always_comb begin
    for (int k = 0; k < SUBBLOCKS; k++) begin
      unique case (skip_q)
        3'd1:    continued[k] = reach[k+1];
        3'd2:    continued[k] = reach[k+2];
        3'd3:    continued[k] = reach[k+3];
        3'd4:    continued[k] = reach[k+4];
        default: continued[k] = reach[k];
      endcase
    end
    if (mode_q == AMODE_BITREV) begin
      continued[0] = origin_q + reverse_low(index_q, span_q);
    end
    if (mode_q == AMODE_PAIRED) begin
      continued[0] = paired_q[0];
      continued[1] = paired_q[1];
    end
  end

  // Offsets of the next two elements of a paired stream, registered with
  // each step so that a continued step reads them straight from flops
  logic    [VLEN_W-1:0] paired_index;
  offset_t              paired_origin;
  logic    [SPAN_W-1:0] paired_jump;

  assign paired_index  = (open_i ? '0 : index_q) + VLEN_W'(count_i);
  assign paired_origin = open_i ? desc_i.offset : origin_q;
  assign paired_jump   = open_i ? desc_i.span : span_q;

  // ==========================================================================
  // Elements of this step
  // ==========================================================================
  offset_t [SUBBLOCKS-1:0] current;

  assign current  = open_i ? opened_any : continued;
  assign offset_o = current;

  // ==========================================================================
  // Advance
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      window_q  <= '0;
      skip_q    <= '0;
      mode_q    <= AMODE_LINEAR;
      falling_q <= 1'b0;
      step_q    <= '0;
      limit_q   <= '0;
      turned_q  <= '0;
      origin_q  <= '0;
      span_q    <= '0;
      index_q   <= '0;
      paired_q  <= '0;
    end else if (step_i) begin
      paired_q[0] <= paired_at(paired_origin, paired_index, paired_jump);
      paired_q[1] <= paired_at(paired_origin, paired_index + VLEN_W'(1), paired_jump);
      window_q <= current;
      skip_q <= count_i;
      if (open_i) begin
        mode_q    <= desc_i.mode;
        falling_q <= open_falling;
        step_q    <= desc_i.stride[UPPER_W-1:0];
        limit_q   <= open_limit;
        turned_q  <= open_turned;
        origin_q  <= desc_i.offset;
        span_q    <= desc_i.span;
        index_q   <= VLEN_W'(count_i);
      end else begin
        index_q <= index_q + VLEN_W'(count_i);
      end
    end
  end

endmodule
