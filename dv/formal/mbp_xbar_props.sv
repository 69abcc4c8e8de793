// ============================================================================
// mbp_xbar_props.sv  Crossbar ownership and return proof properties
// ============================================================================

module mbp_xbar_props
  import mbp_pkg::*;
  import mbp_xbar_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_i,

    // Register bus and table
    input logic                   reg_req_i,
    input logic                   reg_we_i,
    input logic   [   REG_AW-1:0] reg_addr_i,
    input logic   [     XLEN-1:0] reg_wdata_i,
    input logic                   reg_err_i,
    input owner_e [NUM_BANKS-1:0] owner_i,
    input logic   [NUM_BANKS-1:0] pending_i,

    // Port steps as presented
    input logic         [NUM_PORTS-1:0]             port_req_i,
    input logic         [NUM_PORTS-1:0]             port_open_i,
    input logic         [NUM_PORTS-1:0]             port_write_i,
    input stream_desc_t [NUM_PORTS-1:0]             port_desc_i,
    input logic         [NUM_PORTS-1:0][BANK_W-1:0] port_bank_i,
    input logic         [NUM_PORTS-1:0][       2:0] port_count_i,
    input logic         [NUM_PORTS-1:0][ TAG_W-1:0] port_tag_i,

    // Bank side
    input allow_e [NUM_BANKS-1:0]      allow_i,
    input logic   [NUM_BANKS-1:0]      bank_req_i,
    input logic   [NUM_BANKS-1:0]      bank_write_i,
    input logic   [NUM_BANKS-1:0][2:0] bank_count_i,

    // Port returns
    input logic [NUM_PORTS-1:0]            port_rvalid_i,
    input logic [NUM_PORTS-1:0][      2:0] port_rcount_i,
    input logic [NUM_PORTS-1:0][TAG_W-1:0] port_rtag_i
);

  localparam int unsigned SEQ_W = TAG_W - 4;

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

  // Tag counter per port: a read step carries its port and a running count
  logic [NUM_PORTS-1:0][SEQ_W-1:0] read_seq_q;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_seq
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        read_seq_q[i] <= '0;
      end else if (port_req_i[i] && !port_write_i[i]) begin
        read_seq_q[i] <= read_seq_q[i] + SEQ_W'(1);
      end
    end

    always_comb begin
      if (port_req_i[i] && !port_write_i[i]) assume (port_tag_i[i] == {4'(i), read_seq_q[i]});
    end
  end

  // ==========================================================================
  // Accepted commands, two cycles deep
  // ==========================================================================
  logic                   cmd_accept;
  owner_e                 cmd_result;
  logic   [          1:0] cmd_valid_q;
  logic   [   BANK_W-1:0] cmd_bank_q    [2];
  owner_e                 cmd_result_q  [2];
  logic                   core_rst_q;
  owner_e [NUM_BANKS-1:0] owner_q;
  logic                   owner_q_valid;

  assign cmd_accept = reg_req_i && reg_we_i && (reg_addr_i[PAGE_AW-1:0] == XBAR_OWN_CMD) && !reg_err_i;
  assign cmd_result = (reg_wdata_i[OWN_CMD_OP_LSB+:2] == OWN_RELEASE) ? OWNER_NONE :
                      owner_e'(reg_wdata_i[OWN_CMD_NEW_LSB+:OWN_FIELD_W]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_q   <= '0;
      owner_q_valid <= 1'b0;
    end else begin
      cmd_valid_q   <= {cmd_valid_q[0], cmd_accept};
      owner_q_valid <= 1'b1;
    end
    cmd_bank_q[0]   <= reg_wdata_i[OWN_CMD_BANK_LSB+:BANK_W];
    cmd_bank_q[1]   <= cmd_bank_q[0];
    cmd_result_q[0] <= cmd_result;
    cmd_result_q[1] <= cmd_result_q[0];
    core_rst_q      <= core_rst_i;
    owner_q         <= owner_i;
  end

  // ==========================================================================
  // Command rules against the table in effect
  // ==========================================================================
  own_op_e              rule_op;
  logic    [BANK_W-1:0] rule_bank;
  owner_e               rule_named;
  owner_e               rule_new;
  owner_e               rule_current;
  logic                 rule_new_valid;
  logic                 rule_reject;

  assign rule_op        = own_op_e'(reg_wdata_i[OWN_CMD_OP_LSB+:2]);
  assign rule_bank      = reg_wdata_i[OWN_CMD_BANK_LSB+:BANK_W];
  assign rule_named     = owner_e'(reg_wdata_i[OWN_CMD_NAMED_LSB+:OWN_FIELD_W]);
  assign rule_new       = owner_e'(reg_wdata_i[OWN_CMD_NEW_LSB+:OWN_FIELD_W]);
  assign rule_current   = owner_i[rule_bank];
  assign rule_new_valid = (rule_new != OWNER_NONE) && (rule_new <= OWNER_FE);

  always_comb begin
    case (rule_op)
      OWN_CLAIM: rule_reject = (rule_current != OWNER_NONE) || !rule_new_valid;
      OWN_RELEASE: rule_reject = (rule_named == OWNER_NONE) || (rule_named != rule_current);
      OWN_TRANSFER:
      rule_reject = (rule_named == OWNER_NONE) || (rule_named != rule_current) ||
          !rule_new_valid || (rule_new == rule_current);
      default: rule_reject = 1'b1;
    endcase
    rule_reject = rule_reject || pending_i[rule_bank];
  end

  always_comb begin
    if (!init_q && reg_req_i && reg_we_i && (reg_addr_i[PAGE_AW-1:0] == XBAR_OWN_CMD)) begin
      command_rules : assert (reg_err_i == rule_reject);
    end
  end

  // ==========================================================================
  // Ownership table
  // ==========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_table
    logic   by_command;
    logic   by_core_reset;
    owner_e expected;

    assign by_command = cmd_valid_q[1] && (cmd_bank_q[1] == BANK_W'(b));
    assign by_core_reset = core_rst_q && core_owner(owner_q[b]) && (owner_i[b] == OWNER_NONE);
    assign expected = (core_rst_q && core_owner(cmd_result_q[1])) ? OWNER_NONE : cmd_result_q[1];

    always_comb begin
      if (!init_q) begin
        owner_code : assert (owner_i[b] <= OWNER_FE);
        owner_changes_on_command :
        assert (!owner_q_valid || (owner_i[b] == owner_q[b]) || by_command || by_core_reset);
        owner_takes_command : assert (!by_command || (owner_i[b] == expected));
      end
    end
  end

  always_comb begin
    if (!init_q) one_change_in_flight : assert ((pending_i & (pending_i - 1'b1)) == '0);
  end

  // ==========================================================================
  // Bank entry, reference model
  // ==========================================================================
  logic   [NUM_PORTS-1:0]             step_req_q;
  logic   [NUM_PORTS-1:0]             step_open_q;
  logic   [NUM_PORTS-1:0]             step_write_q;
  logic   [NUM_PORTS-1:0][BANK_W-1:0] step_bank_q;
  amode_e [NUM_PORTS-1:0]             step_mode_q;
  logic   [NUM_PORTS-1:0][       1:0] step_stride_q;
  logic   [NUM_PORTS-1:0][       2:0] step_count_q;
  logic   [NUM_PORTS-1:0][ TAG_W-1:0] step_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_req_q <= '0;
    end else begin
      step_req_q <= port_req_i;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      step_mode_q[i]   <= port_desc_i[i].mode;
      step_stride_q[i] <= port_desc_i[i].stride[1:0];
    end
    step_open_q  <= port_open_i;
    step_write_q <= port_write_i;
    step_bank_q  <= port_bank_i;
    step_count_q <= port_count_i;
    step_tag_q   <= port_tag_i;
  end

  // Stream of each bank's generator, as far as sub-blocks go. A hard reset
  // leaves it LINEAR with stride 0.
  amode_e [NUM_BANKS-1:0]      stream_mode_q;
  logic   [NUM_BANKS-1:0][1:0] stream_stride_q;

  // Two elements of a step clash when their offsets agree modulo 4
  function automatic logic distinct(input amode_e mode, input logic [1:0] stride,
                                    input logic [2:0] count);
    logic [SUBBLOCKS-1:0] used;
    logic                 clash;
    logic [          1:0] lane;
    used  = '0;
    clash = 1'b0;
    // A count above 4 is checked too, and always clashes
    for (int n = 0; n < 8; n++) begin
      lane = 2'(n * int'(stride));
      if (3'(n) < count) begin
        clash      = clash || used[lane];
        used[lane] = 1'b1;
      end
    end
    if (mode == AMODE_BITREV) return count <= 3'd1;
    if (mode == AMODE_PAIRED) return count <= 3'd2;
    return !clash;
  endfunction

  // The lowest-numbered entering port whose owner holds the bank in the
  // entry cycle takes it, and every other step entering the bank is refused.
  // ALU and MAC steps entering under core reset are dropped and take no part.
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] first;
  logic   [NUM_BANKS-1:0]                owner_step;
  logic   [NUM_BANKS-1:0]                owner_write;
  logic   [NUM_BANKS-1:0][          2:0] owner_count;
  logic   [NUM_BANKS-1:0]                owner_open;
  amode_e [NUM_BANKS-1:0]                owner_mode;
  logic   [NUM_BANKS-1:0][          1:0] owner_stride;
  logic   [NUM_PORTS-1:0]                accepted;

  always_comb begin
    accepted = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic taken;
      taken           = 1'b0;
      owner_step[b]   = 1'b0;
      owner_write[b]  = 1'b0;
      owner_count[b]  = '0;
      owner_open[b]   = 1'b0;
      owner_mode[b]   = AMODE_LINEAR;
      owner_stride[b] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic entering;
        entering = step_req_q[i] && (step_bank_q[i] == BANK_W'(b)) &&
            !(core_rst_i && core_owner(PORT_OWNER[i]));
        first[b][i] = entering && (owner_i[b] == PORT_OWNER[i]) && !taken;
        taken = taken || first[b][i];
        if (first[b][i]) begin
          amode_e       mode;
          logic   [1:0] stride;
          mode   = step_open_q[i] ? step_mode_q[i] : stream_mode_q[b];
          stride = step_open_q[i] ? step_stride_q[i] : stream_stride_q[b];
          if (distinct(mode, stride, step_count_q[i])) begin
            owner_step[b]   = 1'b1;
            owner_write[b]  = step_write_q[i];
            owner_count[b]  = step_count_q[i];
            owner_open[b]   = step_open_q[i];
            owner_mode[b]   = mode;
            owner_stride[b] = stride;
            accepted[i]     = 1'b1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic   fields_match;
    allow_e expected_allow;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        stream_mode_q[b]   <= AMODE_LINEAR;
        stream_stride_q[b] <= '0;
      end else if (owner_step[b] && owner_open[b]) begin
        stream_mode_q[b]   <= owner_mode[b];
        stream_stride_q[b] <= owner_stride[b];
      end
    end

    assign fields_match = (bank_write_i[b] == owner_write[b]) && (bank_count_i[b] == owner_count[b]);

    // Ties the design's stored reach to the reference stream for induction
    always_comb begin
      expected_allow = ALLOW_ONE;
      if (distinct(stream_mode_q[b], stream_stride_q[b], 3'd2)) expected_allow = ALLOW_TWO;
      if (distinct(stream_mode_q[b], stream_stride_q[b], 3'd4)) expected_allow = ALLOW_FOUR;
    end

    always_comb begin
      if (!init_q) begin
        owner_steps_only : assert (bank_req_i[b] == owner_step[b]);
        owner_step_fields : assert (!bank_req_i[b] || fields_match);
        reach_matches_stream : assert (allow_i[b] == expected_allow);
      end
    end
  end

  // ==========================================================================
  // Read returns
  // ==========================================================================

  // An accepted read is due at its own port exactly two cycles later
  logic [NUM_PORTS-1:0][1:0]            due_q;
  logic [NUM_PORTS-1:0][1:0][      2:0] due_count_q;
  logic [NUM_PORTS-1:0][1:0][TAG_W-1:0] due_tag_q;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_return
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        due_q[i] <= '0;
      end else begin
        due_q[i] <= {due_q[i][0], accepted[i] && !step_write_q[i]};
      end
      due_count_q[i] <= {due_count_q[i][0], step_count_q[i]};
      due_tag_q[i]   <= {due_tag_q[i][0], step_tag_q[i]};
    end

    logic return_match;

    assign return_match = (port_rtag_i[i] == due_tag_q[i][1]) && (port_rcount_i[i] == due_count_q[i][1]);

    always_comb begin
      if (!init_q) begin
        read_returns_once : assert (port_rvalid_i[i] == due_q[i][1]);
        read_returns_here : assert (!port_rvalid_i[i] || return_match);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (!init_q) begin
      read_returned : cover (port_rvalid_i[0] && port_rvalid_i[3]);
      continued_step_clashes :
      cover (step_req_q[4] && !step_open_q[4] && (step_bank_q[4] == 3'd4) &&
             (owner_i[4] == OWNER_MAC) && !owner_step[4]);
      owner_changed : cover (g_table[2].by_command && (owner_i[2] != OWNER_NONE));
      return_during_handover :
      cover (port_rvalid_i[6] && (owner_q[5] == OWNER_DMA) && (owner_i[5] == OWNER_FE));
      collision_at_handover :
      cover (accepted[7] && (step_bank_q[7] == 3'd5) && step_req_q[6] && (step_bank_q[6] == 3'd5) &&
             (owner_q[5] == OWNER_DMA) && (owner_i[5] == OWNER_FE));
    end
  end

endmodule
