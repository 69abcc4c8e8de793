// ============================================================================
// mbp_cmac_dump.sv  MAC lane sum, POST shift and saturation
// ============================================================================

module mbp_cmac_dump
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
  import mbp_cmac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Accumulators one cycle after the last update of a period
    input logic                   dump_i,
    input vstep_t                 step_i,
    input acc_t   [MAC_LANES-1:0] acc_re_i,
    input acc_t   [MAC_LANES-1:0] acc_im_i,

    output vstore_t store_o
);

  typedef struct packed {
    sum_t value;
    logic up;
  } shifted_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Four-lane sum. Two carry-save rows feed a carry-select add, because its
  // halves still fit the cycle when synthesis builds them as ripple chains.
  localparam int unsigned SPLIT_W = SUM_W / 2;
  localparam int unsigned UPPER_W = SUM_W - SPLIT_W;

  function automatic sum_t lane_sum(input acc_t [MAC_LANES-1:0] acc);
    sum_t               sum0;
    sum_t               carry0;
    sum_t               sum1;
    sum_t               carry1;
    logic [  SPLIT_W:0] low;
    logic [UPPER_W-1:0] upper;
    logic [UPPER_W-1:0] upper_carried;
    sum0 = sum_t'(acc[0]) ^ sum_t'(acc[1]) ^ sum_t'(acc[2]);
    carry0 = ((sum_t'(acc[0]) & sum_t'(acc[1])) | (sum_t'(acc[0]) & sum_t'(acc[2])) |
              (sum_t'(acc[1]) & sum_t'(acc[2]))) << 1;
    sum1 = sum0 ^ carry0 ^ sum_t'(acc[3]);
    carry1 = ((sum0 & carry0) | (sum0 & sum_t'(acc[3])) | (carry0 & sum_t'(acc[3]))) << 1;
    low = {1'b0, sum1[SPLIT_W-1:0]} + {1'b0, carry1[SPLIT_W-1:0]};
    upper = sum1[SUM_W-1:SPLIT_W] + carry1[SUM_W-1:SPLIT_W];
    upper_carried = sum1[SUM_W-1:SPLIT_W] + carry1[SUM_W-1:SPLIT_W] + UPPER_W'(1);
    return {low[SPLIT_W] ? upper_carried : upper, low[SPLIT_W-1:0]};
  endfunction

  // Arithmetic shift with the round-half-to-even increment beside it
  function automatic shifted_t shift_round(input sum_t value, input logic [POST_SHIFT_W-1:0] shift);
    shifted_t             result;
    logic     [SUM_W-1:0] below;
    logic     [  SUM_W:0] guard_bits;
    logic                 guard;
    logic                 sticky;
    result.value = value >>> shift;
    guard_bits = ({value, 1'b0} >> shift) & (SUM_W + 1)'(1);
    guard = (guard_bits != '0);
    below = (shift > POST_SHIFT_W'(1)) ? ((SUM_W'(1) << (shift - POST_SHIFT_W'(1))) - SUM_W'(1)) :
                                         '0;
    sticky = |(value & below);
    result.up = guard && (sticky || result.value[0]);
    return result;
  endfunction

  function automatic part_t sat_part(input sum_t value, input logic up);
    sum_t rounded;
    rounded = value + sum_t'(up);
    if (rounded > sum_t'(32767)) return part_t'(32767);
    if (rounded < sum_t'(-32768)) return part_t'(-32768);
    return rounded[IQ_W-1:0];
  endfunction

  // ==========================================================================
  // Lane sum
  // ==========================================================================
  logic   sum_valid_q;
  vstep_t sum_step_q;
  sum_t   sum_re_q;
  sum_t   sum_im_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= dump_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_i) begin
      sum_step_q <= step_i;
      sum_re_q   <= lane_sum(acc_re_i);
      sum_im_q   <= lane_sum(acc_im_i);
    end
  end

  // ==========================================================================
  // POST shift
  // ==========================================================================
  logic     round_valid_q;
  // Only the PC, bank, S descriptor and stream opening are used here
  /* verilator lint_off UNUSEDSIGNAL */
  vstep_t   round_step_q;
  /* verilator lint_on UNUSEDSIGNAL */
  shifted_t round_re_q;
  shifted_t round_im_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      round_valid_q <= 1'b0;
    end else begin
      round_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      round_step_q <= sum_step_q;
      round_re_q   <= shift_round(sum_re_q, sum_step_q.shift);
      round_im_q   <= shift_round(sum_im_q, sum_step_q.shift);
    end
  end

  // ==========================================================================
  // Saturation
  // ==========================================================================
  always_comb begin
    store_o = '0;
    store_o.valid = round_valid_q;
    store_o.open = round_step_q.dump_open;
    store_o.count = 3'd1;
    store_o.pc = round_step_q.pc;
    store_o.bank = round_step_q.bank_s;
    store_o.desc = round_step_q.desc_s;
    store_o.data[0] = {
      sat_part(round_re_q.value, round_re_q.up), sat_part(round_im_q.value, round_im_q.up)
    };
  end

endmodule
