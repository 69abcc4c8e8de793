// ============================================================================
// mbp_vlsu_chk.sv  Port step and read data assertions
// ============================================================================

module mbp_vlsu_chk
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
#(
    parameter int unsigned LANES = ALU_LANES,
    parameter bit MAC_OPERANDS = 1'b0
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               flush_i,
    input logic               step_valid_i,
    input logic               a_req_i,
    input logic               a_open_i,
    input stream_desc_t       a_desc_i,
    input logic         [2:0] a_count_i,
    input logic               a_refused_i,
    input logic               a_rvalid_i,
    input logic               b_rvalid_i,
    input logic         [2:0] b_rcount_i,
    input logic               b_req_i,
    input logic               b_open_i,
    input stream_desc_t       b_desc_i,
    input logic         [2:0] b_count_i,
    input logic               s_req_i,
    input logic               s_open_i,
    input stream_desc_t       s_desc_i,
    input logic         [2:0] s_count_i,
    input logic               capture_i,

    input logic [    LANES-1:0][SAMPLE_W-1:0] lane_a_i,
    input logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b_i,

    // Radix-4 operand map
    input logic   [SUBBLOCKS/2-1:0][SAMPLE_W-1:0] lane_c_i,
    input logic                                   lane_valid_i,
    input vstep_t                                 lane_step_i,
    input logic   [      LANES-1:0]               lane_mask_i,
    input logic   [  SUBBLOCKS-1:0][SAMPLE_W-1:0] a_rdata_i,
    input logic   [  SUBBLOCKS-1:0][SAMPLE_W-1:0] b_rdata_i,
    input logic   [            2:0][SAMPLE_W-1:0] twiddle_i,
    input logic                                   quad_cap_i,
    input logic   [     VLEN_W-1:0]               quad_index_i,
    input logic                                   quad_first_i,
    input logic                                   quad_second_i
);

  // ==========================================================================
  // Step timing
  // ==========================================================================
  read_after_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i && !flush_i |=> a_req_i)
  else $error("vlsu: decided step not presented in the next cycle");

  read_only_after_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_req_i |-> $past(step_valid_i))
  else $error("vlsu: A step presented without a decision");

  data_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_req_i && !flush_i ##1 !flush_i ##1 !a_refused_i && !flush_i ##1 !flush_i
      |-> a_rvalid_i && capture_i)
  else $error("vlsu: read data of a step not taken three cycles after it");

  // ==========================================================================
  // Elements of one step in distinct sub-blocks
  // ==========================================================================
  function automatic int unsigned allowed(input stream_desc_t desc);
    if (desc.mode == AMODE_BITREV) return 1;
    if (desc.mode == AMODE_PAIRED) return 2;
    if (desc.stride[0]) return 4;
    if (desc.stride[1]) return 2;
    return 1;
  endfunction

  stream_desc_t a_open_desc;
  stream_desc_t b_open_desc;
  stream_desc_t s_open_desc;

  always_ff @(posedge clk_i) begin
    if (a_req_i && a_open_i) a_open_desc <= a_desc_i;
    if (b_req_i && b_open_i) b_open_desc <= b_desc_i;
    if (s_req_i && s_open_i) s_open_desc <= s_desc_i;
  end

  a_subblocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_req_i |-> 32'(a_count_i) <= allowed(
      a_open_i ? a_desc_i : a_open_desc
  ))
  else $error("vlsu: A step of %0d elements beyond its stride rate", a_count_i);

  b_subblocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_req_i |-> 32'(b_count_i) <= allowed(
      b_open_i ? b_desc_i : b_open_desc
  ))
  else $error("vlsu: B step of %0d elements beyond its stride rate", b_count_i);

  s_subblocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_req_i |-> 32'(s_count_i) <= allowed(
      s_open_i ? s_desc_i : s_open_desc
  ))
  else $error("vlsu: S step of %0d results beyond what the S port takes", s_count_i);

  // The coverage simulator drops disable iff on an and of two implications,
  // so each port has its own property.
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_req_i |-> a_count_i inside {[1 : 4]})
  else $error("vlsu: A step count out of range");

  s_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_req_i |-> s_count_i inside {[1 : 4]})
  else $error("vlsu: S step count out of range");

  // ==========================================================================
  // Unused lanes hold their input registers
  // ==========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_lane_a
    lane_a_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
        lane_a_i[l]
    ) |-> $past(
        a_rvalid_i || quad_second_i
    ))
    else $error("vlsu: A lane %0d changed without read data", l);
  end

  // B lanes carry the second operand only, element i of a B step. With the
  // MAC operand map they also take A for a square and a twiddle for a
  // butterfly, always in a cycle of A read data.
  for (genvar i = 0; i < SUBBLOCKS; i++) begin : g_lane_b
    if (MAC_OPERANDS) begin : g_mac
      lane_b_holds :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
          lane_b_i[i]
      ) |-> $past(
          a_rvalid_i || quad_second_i
      ))
      else $error("vlsu: MAC B lane %0d changed without read data", i);
    end else begin : g_alu
      lane_b_holds :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
          lane_b_i[i]
      ) |-> $past(
          b_rvalid_i && (32'(b_rcount_i) > i)
      ))
      else $error("vlsu: B lane %0d changed without an element of B read data", i);
    end
  end

  // ==========================================================================
  // Radix-4 operands
  // ==========================================================================
  if (MAC_OPERANDS) begin : g_quad
    // The pair's second step is captured right after its first
    quad_pair_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) quad_first_i |-> $past(
        quad_cap_i && !quad_index_i[0]
    ) && ($past(
        quad_index_i
    ) + VLEN_W'(1) == quad_index_i))
    else $error("vlsu: radix-4 pair's second step without its first");

    // No step of another operation is captured beside the last pair's second
    // butterfly
    quad_second_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        quad_second_i |-> !(capture_i && !quad_cap_i))
    else $error("vlsu: step of another operation beside a radix-4 second butterfly");

    quad_all_lanes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_valid_i && (lane_step_i.op == 7'(MAC_BFLY4)) |-> lane_mask_i == '1)
    else $error("vlsu: radix-4 butterfly on lanes %b", lane_mask_i);

    // Butterfly n: x1 and x3 from the second step, x0 and x2 from the first,
    // which arrived one cycle earlier
    quad_first_operands :
    assert property (@(posedge clk_i) disable iff (!rst_ni) quad_first_i |=> (lane_a_i[1] == $past(
        a_rdata_i[0]
    )) && (lane_a_i[3] == $past(
        b_rdata_i[0]
    )) && (lane_a_i[2] == $past(
        b_rdata_i[0], 2
    )) && (lane_c_i[0] == $past(
        a_rdata_i[0], 2
    )) && (lane_b_i[3:1] == $past(
        twiddle_i
    )))
    else $error("vlsu: radix-4 first butterfly of a pair with wrong operands");

    // Butterfly n+1 a cycle later: x1 and x3 held for one cycle, x0 and x2
    // for two
    quad_second_operands :
    assert property (@(posedge clk_i) disable iff (!rst_ni) quad_second_i |=> (lane_a_i[1] == $past(
        a_rdata_i[1], 2
    )) && (lane_a_i[3] == $past(
        b_rdata_i[1], 2
    )) && (lane_a_i[2] == $past(
        b_rdata_i[1], 3
    )) && (lane_c_i[0] == $past(
        a_rdata_i[1], 3
    )) && (lane_b_i[3:1] == $past(
        twiddle_i
    )))
    else $error("vlsu: radix-4 second butterfly of a pair with wrong operands");
  end

  // ==========================================================================
  // Demapper operands
  // ==========================================================================
  if (MAC_OPERANDS) begin : g_demap
    logic                               demap;
    logic [SUBBLOCKS-1:0][    IQ_W-1:0] weight;
    logic [SUBBLOCKS-1:0][    IQ_W-1:0] b_weight;
    logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] a_data_q;
    logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] b_data_q;

    always_ff @(posedge clk_i) begin
      a_data_q <= a_rdata_i;
      b_data_q <= b_rdata_i;
    end

    // Symbol i in lane i with w' in both parts of its second operand, w' the
    // weight of B or the constant, zero when it is negative
    assign demap = lane_valid_i && (lane_step_i.op == 7'(MAC_DEMAP));

    always_comb begin
      for (int unsigned i = 0; i < SUBBLOCKS; i++) begin
        b_weight[i] = b_data_q[i][SAMPLE_W-1:IQ_W];
        weight[i]   = lane_step_i.use_b ? b_weight[i] : lane_step_i.demap_weight;
        if (weight[i][IQ_W-1]) weight[i] = '0;
      end
    end

    demap_mask :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        demap |-> lane_mask_i == LANES'((1 << lane_step_i.count) - 1))
    else $error("vlsu: DEMAP step of %0d symbols on lanes %b", lane_step_i.count, lane_mask_i);

    for (genvar i = 0; i < SUBBLOCKS; i++) begin : g_lane
      demap_lane_operands :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          demap && (i < 32'(lane_step_i.count)) |->
          (lane_a_i[i] == a_data_q[i]) && (lane_b_i[i] == {weight[i], weight[i]}))
      else $error("vlsu: DEMAP lane %0d operands", i);
    end

    // Zero and negative weights from B, counted at lane 0
    cover_demap_weight_b_zero :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        demap && lane_step_i.use_b && (b_weight[0] == '0));

    cover_demap_weight_b_negative :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        demap && lane_step_i.use_b && b_weight[0][IQ_W-1]);
  end

endmodule
