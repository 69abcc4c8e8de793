// ============================================================================
// mbp_vlsu_chk.sv  Port step and read data assertions
// ============================================================================

module mbp_vlsu_chk
  import mbp_pkg::*;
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
    input logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b_i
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
        a_rvalid_i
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
          a_rvalid_i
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

endmodule
