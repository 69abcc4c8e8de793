// ============================================================================
// mbp_xbar_chk.sv  Crossbar ownership and return checks
// ============================================================================

module mbp_xbar_chk
  import mbp_pkg::*;
  import mbp_xbar_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   core_rst_i,
    input logic                                   reg_req,
    input logic                                   reg_we,
    input logic   [    REG_AW-1:0]                reg_addr,
    input logic   [      XLEN-1:0]                reg_wdata,
    input logic                                   reg_err,
    input owner_e [ NUM_BANKS-1:0]                owner,
    input logic   [ NUM_BANKS-1:0]                own_pending,
    input logic   [NUM_OWNERS-1:0]                own_refused,
    input logic   [ NUM_BANKS-1:0]                bank_req,
    input logic   [ NUM_PORTS-1:0]                live,
    input logic   [ NUM_BANKS-1:0][NUM_PORTS-1:0] grant,
    input logic   [ NUM_PORTS-1:0]                in_req_q,
    input logic   [ NUM_PORTS-1:0]                in_open_q,
    input logic   [ NUM_PORTS-1:0][NUM_BANKS-1:0] in_select_q,
    input logic   [ NUM_PORTS-1:0]                accept,
    input logic   [ NUM_PORTS-1:0]                in_write_q,
    input logic   [ NUM_PORTS-1:0][          2:0] in_count_q,
    input logic   [ NUM_PORTS-1:0]                out_rvalid_q,
    input logic   [ NUM_PORTS-1:0][          2:0] out_rcount_q,
    input logic   [ NUM_PORTS-1:0]                out_refused_q
);

  // ==========================================================================
  // Accepted commands, two cycles deep
  // ==========================================================================
  logic                               cmd_valid;
  logic   [   BANK_W-1:0]             cmd_bank;
  owner_e                             cmd_result;
  logic   [          1:0]             cmd_valid_q;
  logic   [          1:0][BANK_W-1:0] cmd_bank_q;
  owner_e [          1:0]             cmd_result_q;
  logic                               core_rst_q;
  owner_e [NUM_BANKS-1:0]             owner_q;
  logic                               started_q;

  assign cmd_valid = reg_req && reg_we && (reg_addr[PAGE_AW-1:0] == XBAR_OWN_CMD) && !reg_err;
  assign cmd_bank = reg_wdata[OWN_CMD_BANK_LSB+:BANK_W];
  assign cmd_result = (reg_wdata[OWN_CMD_OP_LSB+:2] == OWN_RELEASE)
                    ? OWNER_NONE
                    : owner_e'(reg_wdata[OWN_CMD_NEW_LSB+:3]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_q <= '0;
      started_q   <= 1'b0;
    end else begin
      cmd_valid_q <= {cmd_valid_q[0], cmd_valid};
      started_q   <= 1'b1;
    end
    cmd_bank_q   <= {cmd_bank_q[0], cmd_bank};
    cmd_result_q <= {cmd_result_q[0], cmd_result};
    core_rst_q   <= core_rst_i;
    owner_q      <= owner;
  end

  // ==========================================================================
  // Ownership table
  // ==========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_owner
    logic   changed_by_cmd;
    owner_e expected;

    assign changed_by_cmd = cmd_valid_q[1] && (cmd_bank_q[1] == BANK_W'(b));
    assign expected = (core_rst_q && core_owner(cmd_result_q[1])) ? OWNER_NONE : cmd_result_q[1];

    // The copies of the last cycle are compared only when it was out of
    // reset, because a one-cycle reset leaves them holding its state
    owner_changes_on_command :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q && owner[b] != owner_q[b] |->
          changed_by_cmd || (core_rst_q && core_owner(
        owner_q[b]
    ) && owner[b] == OWNER_NONE))
    else mbp_tb_pkg::note_error($sformatf("%m: owner of bank %0d changed without a command", b));

    owner_takes_command :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q && changed_by_cmd |-> owner[b] == expected)
    else mbp_tb_pkg::note_error($sformatf("%m: bank %0d did not take its command", b));

    pending_one_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        own_pending[b] |-> cmd_valid_q[0] && cmd_bank_q[0] == BANK_W'(b))
    else mbp_tb_pkg::note_error($sformatf("%m: bank %0d pending without a command", b));

    owner_code_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owner[b] <= OWNER_FE)
    else mbp_tb_pkg::note_error($sformatf("%m: bank %0d has owner code %0d", b, owner[b]));
  end

  // ==========================================================================
  // Bank access
  // ==========================================================================

  // A live step whose owner holds the bank in its entry cycle
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] match;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        match[b][i] = live[i] && in_select_q[i][b] && (owner[b] == PORT_OWNER[i]);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant[b]))
    else mbp_tb_pkg::note_error($sformatf("%m: bank %0d granted twice", b));

    lowest_holder_wins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant[b] == (match[b] & ~(match[b] - NUM_PORTS'(1))))
    else
      mbp_tb_pkg::note_error(
          $sformatf("%m: bank %0d not granted to its lowest entering port of the owner", b));

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
      owner_only :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          grant[b][i] |->
            owner[b] == PORT_OWNER[i] && !(core_rst_i && core_owner(
          PORT_OWNER[i]
      )))
      else
        mbp_tb_pkg::note_error($sformatf("%m: port %0d granted bank %0d without owning it", i, b));
    end
  end

  // ==========================================================================
  // Port signals
  // ==========================================================================
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    rcount_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_rvalid_q[i] |-> out_rcount_q[i] inside {[3'd1 : 3'd4]})
    else mbp_tb_pkg::note_error($sformatf("%m: port %0d returned count %0d", i, out_rcount_q[i]));

    step_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        in_req_q[i]
    ) && (!in_req_q[i] || !$isunknown(
        {in_open_q[i], in_write_q[i], in_select_q[i], in_count_q[i]}
    )))
    else mbp_tb_pkg::note_error($sformatf("%m: port %0d step control unknown", i));

    one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_req_q[i] |-> $onehot(in_select_q[i]))
    else
      mbp_tb_pkg::note_error($sformatf(
                             "%m: port %0d step names %0d banks", i, $countones(in_select_q[i])));

    step_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_req_q[i] |-> in_count_q[i] inside {[3'd1 : 3'd4]})
    else mbp_tb_pkg::note_error($sformatf("%m: port %0d step of %0d elements", i, in_count_q[i]));

    refused_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {out_rvalid_q[i], out_refused_q[i]}
    ))
    else mbp_tb_pkg::note_error($sformatf("%m: port %0d rvalid or refused unknown", i));
  end

  no_refusal_of_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !own_refused[OWNER_NONE])
  else mbp_tb_pkg::note_error($sformatf("%m: refusal pulse for NONE"));

  one_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(own_pending))
  else mbp_tb_pkg::note_error($sformatf("%m: two banks pending"));

  // ==========================================================================
  // Read return scoreboard
  // ==========================================================================

  // Every accepted read is due at its port two cycles after it entered the
  // bank, and must return there exactly once.
  typedef struct {
    longint unsigned due;
    int unsigned     count;
  } tag_t;

  tag_t            tags  [NUM_PORTS][$];
  longint unsigned cycle;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle <= 0;
      for (int i = 0; i < NUM_PORTS; i++) tags[i].delete();
    end else begin
      cycle <= cycle + 1;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (out_rvalid_q[i]) begin
          if (tags[i].size() == 0 || tags[i][0].due != cycle) begin
            mbp_tb_pkg::note_error($sformatf("%m: port %0d read data with no read due", i));
          end else begin
            if (tags[i][0].count != int'(out_rcount_q[i])) begin
              mbp_tb_pkg::note_error(
                  $sformatf(
                  "%m: port %0d returned %0d samples, %0d due", i, out_rcount_q[i], tags[i][0].count
                  ));
            end
            void'(tags[i].pop_front());
          end
        end
        while (tags[i].size() > 0 && tags[i][0].due <= cycle) begin
          mbp_tb_pkg::note_error($sformatf(
                                 "%m: port %0d lost a read due in cycle %0d", i, tags[i][0].due));
          void'(tags[i].pop_front());
        end
        if (accept[i] && !in_write_q[i]) begin
          tags[i].push_back('{due: cycle + 2, count: int'(in_count_q[i])});
        end
      end
    end
  end

endmodule
