// ============================================================================
// mbp_xbar_formal_sva.sv  Crossbar proof properties as concurrent assertions
// ============================================================================

module mbp_xbar_formal_sva
  import mbp_pkg::*;
  import mbp_xbar_pkg::*;
(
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

    // Bank side
    input logic [NUM_BANKS-1:0]            bank_req_i,
    input logic [NUM_BANKS-1:0]            bank_write_i,
    input logic [NUM_BANKS-1:0][      2:0] bank_count_i,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] bank_rdata_i,

    // Port returns
    input logic [NUM_PORTS-1:0]            port_rvalid_i,
    input logic [NUM_PORTS-1:0][      2:0] port_rcount_i,
    input logic [NUM_PORTS-1:0][ROW_W-1:0] port_rdata_i
);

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

  command_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (reg_req_i && reg_we_i && (reg_addr_i[PAGE_AW-1:0] == XBAR_OWN_CMD)) |->
      (reg_err_i == rule_reject))
  else $error("xbar: ownership command answered against the rules");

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

    owner_code :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owner_i[b] <= OWNER_FE)
    else $error("xbar: bank %0d holds an unknown owner code", b);

    owner_changes_on_command :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !owner_q_valid || (owner_i[b] == owner_q[b]) || by_command || by_core_reset)
    else $error("xbar: owner of bank %0d changed without a command two cycles before", b);

    owner_takes_command :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !by_command || (owner_i[b] == expected))
    else $error("xbar: bank %0d did not take its command", b);
  end

  one_change_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pending_i))
  else $error("xbar: changes in flight on several banks");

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
  // ALU and MAC steps entering under core reset are dropped and take no part,
  // and so is every step entering in a hard reset cycle.
  logic   [NUM_BANKS-1:0]             owner_step;
  logic   [NUM_BANKS-1:0]             owner_write;
  logic   [NUM_BANKS-1:0][       2:0] owner_count;
  logic   [NUM_BANKS-1:0]             owner_open;
  amode_e [NUM_BANKS-1:0]             owner_mode;
  logic   [NUM_BANKS-1:0][       1:0] owner_stride;
  logic   [NUM_PORTS-1:0]             accepted;
  logic   [NUM_PORTS-1:0][BANK_W-1:0] accepted_bank;

  always_comb begin
    accepted      = '0;
    accepted_bank = '0;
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
        logic holder;
        amode_e mode;
        logic [1:0] stride;
        holder = rst_ni && step_req_q[i] && (step_bank_q[i] == BANK_W'(b)) &&
            !(core_rst_i && core_owner(PORT_OWNER[i])) && (owner_i[b] == PORT_OWNER[i]);
        mode = step_open_q[i] ? step_mode_q[i] : stream_mode_q[b];
        stride = step_open_q[i] ? step_stride_q[i] : stream_stride_q[b];
        if (holder && !taken && distinct(mode, stride, step_count_q[i])) begin
          owner_step[b]    = 1'b1;
          owner_write[b]   = step_write_q[i];
          owner_count[b]   = step_count_q[i];
          owner_open[b]    = step_open_q[i];
          owner_mode[b]    = mode;
          owner_stride[b]  = stride;
          accepted[i]      = 1'b1;
          accepted_bank[i] = BANK_W'(b);
        end
        taken = taken || holder;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic fields_match;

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

    owner_steps_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_req_i[b] == owner_step[b])
    else $error("xbar: bank %0d request differs from the owner step", b);

    owner_step_fields :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !bank_req_i[b] || fields_match)
    else $error("xbar: bank %0d step fields differ from the owner port", b);
  end

  // ==========================================================================
  // Read returns
  // ==========================================================================

  // An accepted read is due at its own port exactly two cycles later, with
  // the data its bank returned one cycle before
  logic [NUM_BANKS-1:0][ROW_W-1:0]             bank_rdata_q;
  logic [NUM_PORTS-1:0][      1:0]             due_q;
  logic [NUM_PORTS-1:0][      1:0][       2:0] due_count_q;
  logic [NUM_PORTS-1:0][      1:0][BANK_W-1:0] due_bank_q;

  always_ff @(posedge clk_i) begin
    bank_rdata_q <= bank_rdata_i;
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_return
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        due_q[i] <= '0;
      end else begin
        due_q[i] <= {due_q[i][0], accepted[i] && !step_write_q[i]};
      end
      due_count_q[i] <= {due_count_q[i][0], step_count_q[i]};
      due_bank_q[i]  <= {due_bank_q[i][0], accepted_bank[i]};
    end

    logic return_match;

    // Case equality, so that a read of a row never written returns its
    // unknown value without a false failure
    assign return_match = (port_rdata_i[i] === bank_rdata_q[due_bank_q[i][1]]) &&
        (port_rcount_i[i] == due_count_q[i][1]);

    read_returns_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_rvalid_i[i] == due_q[i][1])
    else $error("xbar: port %0d return not two cycles after its accepted read", i);

    read_returns_here :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !port_rvalid_i[i] || return_match)
    else $error("xbar: port %0d returned data or count not of its read", i);
  end

endmodule
