// ============================================================================
// mbp_xbar_regs.sv  Ownership table, XBAR page and bank counters
// ============================================================================

module mbp_xbar_regs
  import mbp_pkg::*;
  import mbp_xbar_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    core_rst_i,
           mbp_regbus_if.slave                      regbus,
    input  logic               [NUM_BANKS-1:0]      step_valid_i,
    input  logic               [NUM_BANKS-1:0]      step_write_i,
    input  logic               [NUM_BANKS-1:0][2:0] step_count_i,
    output owner_e             [NUM_BANKS-1:0]      owner_o,
    output logic               [NUM_BANKS-1:0]      pending_o,
    output owner_e                                  pending_owner_o
);

  // ==========================================================================
  // Register decode
  // ==========================================================================
  logic [PAGE_AW-1:0] offset;
  logic               sel_cmd;
  logic               sel_table;
  logic               sel_count;
  logic [ BANK_W-1:0] count_bank;
  logic               count_wr;

  assign offset = regbus.addr[PAGE_AW-1:0];
  assign sel_cmd = offset == XBAR_OWN_CMD;
  assign sel_table = offset == XBAR_OWN_TABLE;
  assign sel_count  = (offset[PAGE_AW-1:COUNT_SEL_LSB] == XBAR_COUNT_BASE[PAGE_AW-1:COUNT_SEL_LSB])
                   && (offset[1:0] == 2'b00);
  assign count_bank = offset[COUNT_BANK_LSB+:BANK_W];
  assign count_wr = offset[COUNT_WR_BIT];

  // ==========================================================================
  // Ownership command check
  // ==========================================================================
  // The check reads the owner of each bank as one-hot bits registered from
  // the table's next state, so the bank select comes straight from flops.
  localparam int unsigned OWNER_CODES = 2 ** OWN_FIELD_W;

  own_op_e                                    cmd_op;
  logic    [     BANK_W-1:0]                  cmd_bank;
  owner_e                                     cmd_named;
  owner_e                                     cmd_new;
  logic                                       cmd_write;
  logic                                       cmd_reject;
  logic                                       cmd_accept;
  owner_e                                     cmd_result;
  logic                                       new_valid;
  logic    [  NUM_BANKS-1:0][OWNER_CODES-1:0] held_q;

  assign cmd_op     = own_op_e'(regbus.wdata[OWN_CMD_OP_LSB+:2]);
  assign cmd_bank   = regbus.wdata[OWN_CMD_BANK_LSB+:BANK_W];
  assign cmd_named  = owner_e'(regbus.wdata[OWN_CMD_NAMED_LSB+:OWN_FIELD_W]);
  assign cmd_new    = owner_e'(regbus.wdata[OWN_CMD_NEW_LSB+:OWN_FIELD_W]);
  assign cmd_write  = regbus.req && regbus.we && sel_cmd;
  assign new_valid  = (cmd_new != OWNER_NONE) && (cmd_new <= OWNER_FE);

  // Every bank forms its verdict from its one-hot owner bits, and the
  // command's bank picks one last, so the check stays short behind the
  // register decoder's write data select.
  logic [  NUM_BANKS-1:0] bank_sel;
  logic [OWNER_CODES-1:0] named_sel;
  logic [OWNER_CODES-1:0] new_sel;
  logic [  NUM_BANKS-1:0] bank_reject;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_sel[b] = cmd_bank == BANK_W'(b);
    end
    for (int code = 0; code < OWNER_CODES; code++) begin
      named_sel[code] = cmd_named == owner_e'(code);
      new_sel[code]   = cmd_new == owner_e'(code);
    end
  end

  // NONE holds no bank, so a RELEASE or TRANSFER naming it is rejected
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic owned;
      logic named_held;
      logic new_held;

      owned      = !held_q[b][OWNER_NONE];
      named_held = (cmd_named != OWNER_NONE) && |(held_q[b] & named_sel);
      new_held   = |(held_q[b] & new_sel);
      unique case (cmd_op)
        OWN_CLAIM: bank_reject[b] = owned || !new_valid;
        OWN_RELEASE: bank_reject[b] = !named_held;
        OWN_TRANSFER: bank_reject[b] = !named_held || !new_valid || new_held;
        default: bank_reject[b] = 1'b1;
      endcase
      if (pending_o[b]) begin
        bank_reject[b] = 1'b1;
      end
    end
  end

  assign cmd_reject = |(bank_reject & bank_sel);

  assign cmd_accept = cmd_write && !cmd_reject;
  assign cmd_result = (cmd_op == OWN_RELEASE) ? OWNER_NONE : cmd_new;

  assign regbus.err = regbus.req && (!(sel_cmd || sel_table || sel_count) || (cmd_write && cmd_reject));

  // ==========================================================================
  // Table and change in flight
  // ==========================================================================
  owner_e [NUM_BANKS-1:0] owner_q;
  logic                   pend_valid_q;
  logic   [   BANK_W-1:0] pend_bank_q;
  owner_e                 pend_owner_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_bank_q  <= '0;
      pend_owner_q <= OWNER_NONE;
    end else begin
      pend_valid_q <= cmd_accept;
      pend_bank_q  <= cmd_bank;
      pend_owner_q <= cmd_result;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_owner
    owner_e owner_next;

    assign pending_o[b] = pend_valid_q && (pend_bank_q == BANK_W'(b));

    always_comb begin
      owner_next = pending_o[b] ? pend_owner_q : owner_q[b];
      if (core_rst_i && core_owner(owner_next)) begin
        owner_next = OWNER_NONE;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        owner_q[b] <= OWNER_NONE;
        held_q[b]  <= OWNER_CODES'(1) << OWNER_NONE;
      end else begin
        owner_q[b] <= owner_next;
        held_q[b]  <= OWNER_CODES'(1) << owner_next;
      end
    end
  end

  assign owner_o = owner_q;
  assign pending_owner_o = pend_owner_q;

  // ==========================================================================
  // Bank sample counters
  // ==========================================================================
  logic [NUM_BANKS-1:0][COUNT_W-1:0] rd_count_q;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] wr_count_q;
  logic                              count_set;

  assign count_set = regbus.req && regbus.we && sel_count;

  // A register write wins over the samples of a step accepted in its cycle
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_count
    logic set_rd;
    logic set_wr;

    assign set_rd = count_set && (count_bank == BANK_W'(b)) && !count_wr;
    assign set_wr = count_set && (count_bank == BANK_W'(b)) && count_wr;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_count_q[b] <= '0;
        wr_count_q[b] <= '0;
      end else begin
        if (set_rd) begin
          rd_count_q[b] <= regbus.wdata;
        end else if (step_valid_i[b] && !step_write_i[b]) begin
          rd_count_q[b] <= rd_count_q[b] + COUNT_W'(step_count_i[b]);
        end
        if (set_wr) begin
          wr_count_q[b] <= regbus.wdata;
        end else if (step_valid_i[b] && step_write_i[b]) begin
          wr_count_q[b] <= wr_count_q[b] + COUNT_W'(step_count_i[b]);
        end
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [XLEN-1:0] table_word;
  logic [XLEN-1:0] read_word;
  logic [XLEN-1:0] rdata_q;

  always_comb begin
    table_word = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      table_word[TABLE_NIBBLE*b+:TABLE_NIBBLE] = {pending_o[b], owner_q[b]};
    end
  end

  always_comb begin
    read_word = '0;
    if (sel_table) begin
      read_word = table_word;
    end else if (sel_count) begin
      read_word = count_wr ? wr_count_q[count_bank] : rd_count_q[count_bank];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (regbus.req && !regbus.we) begin
      rdata_q <= read_word;
    end else begin
      rdata_q <= '0;
    end
  end

  assign regbus.rdata = rdata_q;

endmodule
