// ============================================================================
// mbp_cmac_chk.sv  MAC datapath, search and result FIFO assertions
// ============================================================================

module mbp_cmac_chk
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
  import mbp_cmac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stores
    input logic       element_valid_i,
    input logic       dump_valid_i,
    input logic [2:0] dump_count_i,
    input logic [2:0] element_count_i,
    input logic       element_bfly_i,
    input logic       quad_valid_i,
    input logic [2:0] quad_count_i,
    input logic       element_demap_i,

    // Demapper stores, steps and packer
    input logic                                     flush_i,
    input logic                                     demap_valid_i,
    input logic   [              2:0]               demap_count_i,
    input logic   [    SUBBLOCKS-1:0][SAMPLE_W-1:0] demap_data_i,
    input logic                                     demap_take_i,
    input logic                                     demap_pack_valid_i,
    input logic                                     demap_pack_last_i,
    input logic   [              2:0]               demap_pack_count_i,
    input logic   [DEMAP_COUNT_W-1:0]               demap_fill_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input vstep_t                                   lane_step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [    MAC_LANES-1:0][SAMPLE_W-1:0] lane_a_i,
    input logic   [    SUBBLOCKS-1:0][SAMPLE_W-1:0] lane_b_i,
    input logic   [    SUBBLOCKS-1:0][    IQ_W-1:0] lane_cross_i,

    // Lane loads and accumulator controls
    input logic                 lane_valid_i,
    input logic [MAC_LANES-1:0] lane_mask_i,
    input logic [MAC_LANES-1:0] load_1_i,
    input logic [MAC_LANES-1:0] active_0_i,
    input logic [MAC_LANES-1:0] acc_enable_i,
    input logic [MAC_LANES-1:0] active_1_i,
    input logic                 bfly_0_i,
    input logic                 twiddle_ready_i,
    input logic                 quad_0_i,
    input logic                 quad_twiddle_ready_i,

    // Overflow flags
    input logic [MAC_LANES-1:0] acc_ovf_i,
    input logic [MAC_LANES-1:0] acc_ovf_clear_i,

    // Search and FIFO
    input logic                    push_i,
    input logic                    search_last_i,
    input logic                    push_allow_i,
    input logic                    pop_i,
    input logic                    push_ok_i,
    input logic                    dropped_i,
    input logic [FIFO_LEVEL_W-1:0] level_i,
    input logic                    overflow_i,
    input logic                    overflow_clear_i
);

  // ==========================================================================
  // Store stream
  // ==========================================================================
  one_store_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {element_valid_i, dump_valid_i, quad_valid_i, demap_valid_i}
  ))
  else
    $error(
        "cmac: %0d result sources in one cycle",
        32'(element_valid_i) + 32'(dump_valid_i) + 32'(quad_valid_i) + 32'(demap_valid_i)
    );

  element_not_demap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) element_valid_i |-> !element_demap_i)
  else $error("cmac: element store of a DEMAP step");

  quad_four_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quad_valid_i |-> quad_count_i == 3'd4)
  else $error("cmac: radix-4 butterfly store of %0d results", quad_count_i);

  dump_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_valid_i |-> dump_count_i == 3'd1)
  else $error("cmac: dump of %0d results", dump_count_i);

  bfly_result_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      element_valid_i && element_bfly_i |-> element_count_i inside {3'd2, 3'd4})
  else $error("cmac: butterfly step of %0d results", element_count_i);

  // ==========================================================================
  // Demapper words
  // ==========================================================================

  // The words of a step leave six cycles after its symbols reach the lanes,
  // t+11 from the decision. A fault drops the words of every symbol then in
  // the lanes or on its way to them. Words that leave in the fault cycle
  // itself are held back by the load path.
  localparam int unsigned DEMAP_DEPTH = MAC_DEMAP_STORE_LAT - 1 - (BANK_READ_LATENCY + 2);
  localparam int unsigned DEMAP_FLUSH_SPAN = MAC_DEMAP_STORE_LAT - 2;

  logic [DEMAP_FLUSH_SPAN-1:0] flush_history_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_history_q <= '0;
    end else begin
      flush_history_q <= {flush_history_q[DEMAP_FLUSH_SPAN-2:0], flush_i};
    end
  end

  demap_word_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      demap_valid_i |-> demap_count_i inside {[3'd1 : 3'd4]})
  else $error("cmac: DEMAP store of %0d words", demap_count_i);

  demap_store_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) demap_valid_i |-> $past(
      demap_take_i, DEMAP_DEPTH
  ))
  else $error("cmac: DEMAP words without a step %0d cycles before", DEMAP_DEPTH);

  demap_none_after_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) demap_valid_i |-> flush_history_q == '0)
  else $error("cmac: DEMAP words of a symbol that a fault dropped");

  // LLRs are -127 to 127 and padding bytes are zero, so no byte is 0x80
  for (genvar w = 0; w < SUBBLOCKS; w++) begin : g_demap_word
    for (genvar k = 0; k < WORD_BYTES; k++) begin : g_byte
      demap_no_minus_128 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          demap_valid_i && (32'(demap_count_i) > w) |->
          demap_data_i[w][DEMAP_LLR_W*k+:DEMAP_LLR_W] != 8'h80)
      else $error("cmac: DEMAP word %0d byte %0d is -128", w, k);
    end
  end

  demap_last_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      demap_pack_valid_i && demap_pack_last_i |-> demap_pack_count_i != '0)
  else $error("cmac: last DEMAP step without a word");

  demap_fill_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) demap_fill_i < DEMAP_COUNT_W'(WORD_BYTES))
  else $error("cmac: DEMAP packer holds %0d bytes", demap_fill_i);

  demap_empty_after_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(flush_i) |-> demap_fill_i == '0)
  else $error("cmac: DEMAP packer not emptied by a fault");

  // ==========================================================================
  // Cross operand
  // ==========================================================================

  // DEMAP lanes hold the amplitude and w' in both parts, w' the constant
  // weight or zero when it is negative. Lanes past the count hold. Every
  // other operation keeps the cross operand equal to x.I in the lanes it
  // multiplies, lane 0 of a radix-4 butterfly aside.
  logic            demap_lanes;
  logic [IQ_W-1:0] const_weight;

  assign demap_lanes  = lane_valid_i && (lane_step_i.op == 7'(MAC_DEMAP));
  assign const_weight = lane_step_i.demap_weight[IQ_W-1] ? '0 : lane_step_i.demap_weight;

  demap_qam64_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      demap_lanes && (lane_step_i.operand[VOPND_DEMAP_CONST_LSB+:2] == DEMAP_QAM64) |->
      lane_step_i.count <= 3'(MAC_LANES / 2))
  else $error("cmac: 64QAM step of %0d symbols", lane_step_i.count);

  for (genvar l = 0; l < MAC_LANES; l++) begin : g_cross
    demap_operands :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        demap_lanes && (l < 32'(lane_step_i.count)) |->
        (lane_cross_i[l] == IQ_W'(lane_step_i.demap_amp)) &&
        (lane_b_i[l][SAMPLE_W-1:IQ_W] == lane_b_i[l][IQ_W-1:0]) && !lane_b_i[l][SAMPLE_W-1] &&
        (lane_step_i.use_b || (lane_b_i[l][IQ_W-1:0] == const_weight)))
    else $error("cmac: DEMAP lane %0d operands", l);

    demap_lane_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        demap_lanes && (l >= 32'(lane_step_i.count)) |->
        $stable(
        lane_a_i[l]
    ) && $stable(
        lane_b_i[l]
    ) && $stable(
        lane_cross_i[l]
    ))
    else $error("cmac: DEMAP lane %0d past the count changed", l);

    cross_is_x :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_valid_i && !demap_lanes && load_1_i[l] && !(quad_0_i && (l == 0)) |->
        lane_cross_i[l] == lane_a_i[l][SAMPLE_W-1:IQ_W])
    else $error("cmac: lane %0d cross operand differs from x.I", l);
  end

  // ==========================================================================
  // Lane inputs
  // ==========================================================================
  load_only_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((load_1_i & ~active_0_i) == '0) && (lane_valid_i || (load_1_i == '0)))
  else $error("cmac: masked lane %b loaded its operands", load_1_i & ~active_0_i);

  active_from_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_valid_i && !bfly_0_i |-> active_0_i == lane_mask_i)
  else $error("cmac: lanes %b active against mask %b", active_0_i, lane_mask_i);

  lane_0_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid_i |-> active_0_i[0])
  else $error("cmac: step without lane 0");

  enable_only_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acc_enable_i & ~$past(active_1_i)) == '0)
  else $error("cmac: accumulator of a masked lane updated");

  twiddle_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid_i && bfly_0_i |-> $past(
      twiddle_ready_i
  ))
  else $error("cmac: butterfly step without its twiddle lookup");

  quad_twiddle_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid_i && quad_0_i |-> $past(
      quad_twiddle_ready_i
  ))
  else $error("cmac: radix-4 butterfly without its twiddle lookup");

  quad_all_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_valid_i && quad_0_i |-> active_0_i == '1)
  else $error("cmac: radix-4 butterfly on lanes %b", active_0_i);

  // ==========================================================================
  // Overflow flags
  // ==========================================================================
  for (genvar l = 0; l < MAC_LANES; l++) begin : g_ovf
    ovf_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        acc_ovf_i[l]
    ) |-> $past(
        acc_ovf_clear_i[l]
    ))
    else $error("cmac: overflow flag %0d fell without a clear", l);
  end

  // ==========================================================================
  // Search and result FIFO
  // ==========================================================================
  push_at_search_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> search_last_i && push_allow_i)
  else $error("cmac: result push outside the last search update");

  level_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_i <= FIFO_LEVEL_W'(RESULT_FIFO_DEPTH))
  else $error("cmac: result FIFO level %0d", level_i);

  level_tracks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> level_i == $past(
      level_i
  ) + FIFO_LEVEL_W'($past(
      push_ok_i
  )) - FIFO_LEVEL_W'($past(
      pop_i
  )))
  else $error("cmac: result FIFO level does not follow pushes and pops");

  no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> level_i != '0)
  else $error("cmac: pop of an empty result FIFO");

  drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dropped_i |-> push_i && level_i == FIFO_LEVEL_W'(RESULT_FIFO_DEPTH) && !pop_i)
  else $error("cmac: push dropped with room in the result FIFO");

  overflow_from_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(overflow_i) |-> $past(dropped_i))
  else $error("cmac: result FIFO overflow set without a dropped push");

  overflow_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      overflow_i
  ) |-> $past(
      overflow_clear_i && !dropped_i
  ))
  else $error("cmac: result FIFO overflow fell without a clear");

endmodule
