// ============================================================================
// mbp_cmac_chk.sv  MAC datapath, search and result FIFO assertions
// ============================================================================

module mbp_cmac_chk
  import mbp_pkg::*;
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
      {element_valid_i, dump_valid_i, quad_valid_i}
  ))
  else
    $error(
        "cmac: %0d result sources in one cycle",
        32'(element_valid_i) + 32'(dump_valid_i) + 32'(quad_valid_i)
    );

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
