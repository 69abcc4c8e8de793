// ============================================================================
// mbp_vseq_props.sv  Vector queue proof properties
// ============================================================================

module mbp_vseq_props
  import mbp_pkg::*;
#(
    parameter int unsigned SEQ_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue interface
    input logic             push_i,
    input logic [SEQ_W-1:0] push_seq_i,
    input logic             full_i,

    // Queue state
    input logic [      2:0] level_i,
    input logic             head_valid_i,
    input logic [SEQ_W-1:0] head_seq_i,
    input logic             push_ok_i,
    input logic             pop_i,
    input logic             refused_i,
    input logic             faulted_i,
    input logic             fault_now_i
);

  // ==========================================================================
  // Reset and input rules
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // The controller waits in execute while the queue reports full
  always_comb begin
    controller_waits_on_full : assume (!(push_i && full_i));
  end

  // Each entry carries the count of entries written before it in its PC
  logic [SEQ_W-1:0] written_q;
  logic [SEQ_W-1:0] started_q;

  always_comb begin
    if (push_i) assume (push_seq_i == written_q);
  end

  // A fault empties the queue, so the next start is the next write
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= '0;
      started_q <= '0;
    end else begin
      written_q <= written_q + SEQ_W'(push_ok_i);
      if (fault_now_i) begin
        started_q <= written_q + SEQ_W'(push_ok_i);
      end else if (pop_i) begin
        started_q <= started_q + SEQ_W'(1);
      end
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      level_max : assert (level_i <= 3'(VQ_DEPTH));
      start_in_push_order : assert (!pop_i || (head_valid_i && (head_seq_i == started_q)));
      nothing_taken_faulted : assert (!(pop_i && faulted_i));
      nothing_taken_on_refusal : assert (!(pop_i && refused_i));
      no_push_lost_to_full : assert (!push_i || faulted_i || fault_now_i || push_ok_i);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      start_from_full : cover (pop_i && (level_i == 3'(VQ_DEPTH)));
      push_in_fault : cover (push_i && fault_now_i && (level_i != '0));
    end
  end

endmodule
