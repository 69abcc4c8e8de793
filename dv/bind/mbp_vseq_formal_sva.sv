// ============================================================================
// mbp_vseq_formal_sva.sv  Vector queue proof properties as concurrent assertions
// ============================================================================

module mbp_vseq_formal_sva
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue interface
    input logic               push_i,
    input logic [ITCM_AW-1:0] push_pc_i,
    input logic               full_i,

    // Queue state
    input logic [        2:0] level_i,
    input logic               head_valid_i,
    input logic [ITCM_AW-1:0] head_pc_i,
    input logic               push_ok_i,
    input logic               pop_i,
    input logic               refused_i,
    input logic               faulted_i,
    input logic               fault_now_i
);

  localparam int unsigned SHADOW = 8;
  localparam int unsigned SHADOW_W = $clog2(SHADOW);

  // ==========================================================================
  // Shadow queue of written PCs
  // ==========================================================================
  logic [ITCM_AW-1:0] shadow_pc_q[SHADOW];
  logic [SHADOW_W-1:0] shadow_rd_q;
  logic [SHADOW_W-1:0] shadow_wr_q;
  logic [SHADOW_W:0] shadow_level_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fault_now_i) begin
      shadow_rd_q    <= '0;
      shadow_wr_q    <= '0;
      shadow_level_q <= '0;
    end else begin
      shadow_rd_q    <= shadow_rd_q + SHADOW_W'(pop_i);
      shadow_wr_q    <= shadow_wr_q + SHADOW_W'(push_ok_i);
      shadow_level_q <= shadow_level_q - (SHADOW_W + 1)'(pop_i) + (SHADOW_W + 1)'(push_ok_i);
    end
    if (push_ok_i) shadow_pc_q[shadow_wr_q] <= push_pc_i;
  end

  // ==========================================================================
  // Queue
  // ==========================================================================
  controller_waits_on_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_i))
  else $error("vseq: push while the queue reports full");

  logic oldest_match;

  assign oldest_match = head_valid_i && (shadow_level_q != '0) &&
      (head_pc_i == shadow_pc_q[shadow_rd_q]);

  start_in_push_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || oldest_match)
  else $error("vseq: started entry is not the oldest written one");

  queue_level_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_i == 3'(shadow_level_q))
  else $error("vseq: queue level differs from the entries written and not started");

  nothing_taken_faulted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && faulted_i))
  else $error("vseq: entry started while faulted");

  nothing_taken_on_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && refused_i))
  else $error("vseq: entry started in a refusal cycle");

  no_push_lost_to_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !push_i || faulted_i || fault_now_i || push_ok_i)
  else $error("vseq: push lost without a fault");

endmodule
