// ============================================================================
// mbp_xbar.sv  Bank ownership table and port data paths
// ============================================================================

module mbp_xbar
  import mbp_pkg::*;
  import mbp_xbar_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 core_rst_i,
    input logic                 core_rst_next_i,
          mbp_regbus_if.slave   regbus,
          mbp_own_if.xbar       own,
          mbp_bank_if.bank_side ports          [NUM_PORTS],
          mbp_bank_if.port      banks          [NUM_BANKS]
);

  typedef logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] row_t;

  // ==========================================================================
  // Port input registers
  // ==========================================================================
  logic         [NUM_PORTS-1:0]                in_req_q;
  logic         [NUM_PORTS-1:0]                in_open_q;
  logic         [NUM_PORTS-1:0]                in_write_q;
  logic         [NUM_PORTS-1:0][NUM_BANKS-1:0] in_select_q;
  stream_desc_t [NUM_PORTS-1:0]                in_desc_q;
  logic         [NUM_PORTS-1:0][          2:0] in_count_q;
  allow_e       [NUM_PORTS-1:0]                in_allow_q;
  allow_e       [NUM_PORTS-1:0]                in_need_q;
  logic         [NUM_PORTS-1:0]                in_open_fits_q;
  row_t         [NUM_PORTS-1:0]                in_wdata_q;

  logic         [NUM_PORTS-1:0][NUM_BANKS-1:0] select;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    allow_e stream_reach;
    allow_e step_reach;

    assign stream_reach = stream_allow(ports[i].desc.mode, ports[i].desc.stride[1:0]);
    assign step_reach   = step_need(ports[i].count);

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_select
      assign select[i][b] = ports[i].req && (ports[i].bank == BANK_W'(b));
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        in_req_q[i] <= 1'b0;
      end else begin
        in_req_q[i] <= ports[i].req;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ports[i].req) begin
        in_open_q[i]      <= ports[i].open;
        in_write_q[i]     <= ports[i].write;
        in_select_q[i]    <= select[i];
        in_desc_q[i]      <= ports[i].desc;
        in_count_q[i]     <= ports[i].count;
        in_allow_q[i]     <= stream_reach;
        in_need_q[i]      <= step_reach;
        in_open_fits_q[i] <= (step_reach <= stream_reach);
        in_wdata_q[i]     <= ports[i].wdata;
      end
    end
  end

  // ==========================================================================
  // Ownership table and register page
  // ==========================================================================
  owner_e [NUM_BANKS-1:0]      owner;
  logic   [NUM_BANKS-1:0]      pending;
  owner_e                      pending_owner;
  logic   [NUM_BANKS-1:0]      bank_req;
  logic   [NUM_BANKS-1:0]      bank_write;
  logic   [NUM_BANKS-1:0][2:0] bank_count;

  mbp_xbar_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_rst_i     (core_rst_i),
      .regbus         (regbus),
      .step_valid_i   (bank_req),
      .step_write_i   (bank_write),
      .step_count_i   (bank_count),
      .owner_o        (owner),
      .pending_o      (pending),
      .pending_owner_o(pending_owner)
  );

  assign own.owner         = owner;
  assign own.pending       = pending;
  assign own.pending_owner = pending_owner;

  // ==========================================================================
  // Bank grants, decided a cycle ahead
  // ==========================================================================

  // The bank goes to the lowest entering port whose owner holds it in the
  // entry cycle. That owner is the table's next state and comes from flops.
  // A port is ranked only against lower ports of its own owner, which is
  // enough because one owner holds the bank, and keeps the select path short.
  // Under the core reset of the entry cycle no ALU or MAC port takes part.
  owner_e [NUM_BANKS-1:0]                entry_owner;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] winner;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] winner_in_reset;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] grant_q;
  (* keep *)logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] desc_grant_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      entry_owner[b] = pending[b] ? pending_owner : owner[b];
      if (core_rst_i && core_owner(entry_owner[b])) begin
        entry_owner[b] = OWNER_NONE;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic ahead;
        ahead = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (PORT_OWNER[j] == PORT_OWNER[i]) begin
            ahead = ahead || select[j][b];
          end
        end
        winner[b][i]          = select[i][b] && !ahead && (entry_owner[b] == PORT_OWNER[i]);
        winner_in_reset[b][i] = winner[b][i] && !core_owner(PORT_OWNER[i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grant_q      <= '0;
      desc_grant_q <= '0;
    end else begin
      grant_q      <= core_rst_next_i ? winner_in_reset : winner;
      desc_grant_q <= core_rst_next_i ? winner_in_reset : winner;
    end
  end

  // ==========================================================================
  // Sub-block reach of each bank's stream
  // ==========================================================================

  // The reach of a stream and the reach a step needs are decoded when the
  // step is presented, and the stream's reach is kept per bank once it
  // opens, so the entry cycle only compares two 2-bit codes. A step that continues a stream beyond its reach is refused, as
  // a refused first step can leave the bank's earlier stream in place.
  allow_e [NUM_BANKS-1:0]                allow_q;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] fits;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fits
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
      assign fits[b][i] = in_open_q[i] ? in_open_fits_q[i] : (in_need_q[i] <= allow_q[b]);
    end
  end

  // ==========================================================================
  // Bank entry and ownership check
  // ==========================================================================

  // A step enters its bank one cycle after it is presented. Steps of a
  // cluster in core reset and steps under hard reset are dropped unseen.
  logic [NUM_PORTS-1:0]                live;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] grant;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] holds;
  logic [NUM_PORTS-1:0]                owner_ok;
  logic [NUM_PORTS-1:0]                reach_ok;
  logic [NUM_PORTS-1:0]                accept;
  logic [NUM_PORTS-1:0]                refuse;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_live
    assign live[i] = rst_ni && in_req_q[i] && !(core_rst_i && core_owner(PORT_OWNER[i]));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_grant
    assign grant[b] = !rst_ni ? '0 : grant_q[b];

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_holds
      assign holds[b][i] = owner[b] == PORT_OWNER[i];
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic granted;
      granted     = 1'b0;
      owner_ok[i] = 1'b0;
      reach_ok[i] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        granted     = granted | grant[b][i];
        owner_ok[i] = owner_ok[i] | (in_select_q[i][b] & holds[b][i]);
        reach_ok[i] = reach_ok[i] | (in_select_q[i][b] & fits[b][i]);
      end
      accept[i] = granted && owner_ok[i] && reach_ok[i];
      refuse[i] = live[i] && !accept[i];
    end
  end

  // ==========================================================================
  // Bank requests
  // ==========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic                              open;
    logic         [$bits(allow_e)-1:0] open_allow;
    stream_desc_t                      desc;
    row_t                              wdata;

    always_comb begin
      bank_req[b]   = 1'b0;
      bank_write[b] = 1'b0;
      bank_count[b] = '0;
      open          = 1'b0;
      open_allow    = '0;
      desc          = '0;
      wdata         = '0;
      // Only the request carries the hard reset gate. Every other field
      // takes the ungated grant, because its users act only on a request or
      // are in reset themselves, and rst_ni then stays off the carry chains
      // of the bank counters and address generators.
      for (int i = 0; i < NUM_PORTS; i++) begin
        bank_req[b]   = bank_req[b] | (grant[b][i] & holds[b][i] & fits[b][i]);
        bank_write[b] = bank_write[b] | (grant_q[b][i] & in_write_q[i]);
        bank_count[b] = bank_count[b] | ({3{grant_q[b][i]}} & in_count_q[i]);
        open          = open | (grant_q[b][i] & in_open_q[i]);
        open_allow    = open_allow | ({$bits(allow_e) {grant_q[b][i]}} & in_allow_q[i]);
        // The descriptor select has a grant copy of its own, so that it
        // reaches only the descriptor bits. The copy carries keep because
        // synthesis otherwise joins equal registers.
        desc          = desc | ({$bits(stream_desc_t) {desc_grant_q[b][i]}} & in_desc_q[i]);
        wdata         = wdata | ({$bits(row_t) {grant_q[b][i]}} & in_wdata_q[i]);
      end
    end

    // A hard reset leaves the generator at stride 0
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        allow_q[b] <= ALLOW_ONE;
      end else if (bank_req[b] && open) begin
        allow_q[b] <= allow_e'(open_allow);
      end
    end

    assign banks[b].req   = bank_req[b];
    assign banks[b].open  = open;
    assign banks[b].write = bank_write[b];
    assign banks[b].bank  = BANK_W'(b);
    assign banks[b].desc  = desc;
    assign banks[b].count = bank_count[b];
    assign banks[b].wdata = wdata;
  end

  // ==========================================================================
  // Return tags
  // ==========================================================================

  // Each read is tagged with its port at acceptance, so data of steps taken
  // before a hand-over still reaches the old owner.
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] tag_q;
  logic [NUM_BANKS-1:0]                bank_rvalid;
  logic [NUM_BANKS-1:0][          2:0] bank_rcount;
  row_t [NUM_BANKS-1:0]                bank_rdata;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_tag
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        tag_q[b] <= '0;
      end else begin
        tag_q[b] <= (bank_req[b] && !bank_write[b]) ? grant[b] : '0;
      end
    end

    assign bank_rvalid[b] = banks[b].rvalid;
    assign bank_rcount[b] = banks[b].rcount;
    assign bank_rdata[b]  = banks[b].rdata;
  end

  // ==========================================================================
  // Port output registers
  // ==========================================================================
  logic [NUM_PORTS-1:0]      out_rvalid_q;
  logic [NUM_PORTS-1:0][2:0] out_rcount_q;
  row_t [NUM_PORTS-1:0]      out_rdata_q;
  logic [NUM_PORTS-1:0]      out_refused_q;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_out
    logic       rvalid;
    logic [2:0] rcount;
    row_t       rdata;

    always_comb begin
      rvalid = 1'b0;
      rcount = '0;
      rdata  = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic hit;
        hit    = bank_rvalid[b] && tag_q[b][i];
        rvalid = rvalid | hit;
        rcount = rcount | ({3{hit}} & bank_rcount[b]);
        rdata  = rdata | ({$bits(row_t){hit}} & bank_rdata[b]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        out_rvalid_q[i]  <= 1'b0;
        out_rcount_q[i]  <= '0;
        out_refused_q[i] <= 1'b0;
      end else begin
        out_rvalid_q[i]  <= rvalid;
        out_rcount_q[i]  <= rcount;
        out_refused_q[i] <= refuse[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (rvalid) begin
        out_rdata_q[i] <= rdata;
      end
    end

    assign ports[i].rvalid  = out_rvalid_q[i];
    assign ports[i].rcount  = out_rcount_q[i];
    assign ports[i].rdata   = out_rdata_q[i];
    assign ports[i].refused = out_refused_q[i];
  end

  // ==========================================================================
  // Refusal pulses per owner
  // ==========================================================================
  logic [NUM_OWNERS-1:0] owner_refused_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_refused_q <= '0;
    end else begin
      owner_refused_q <= '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (refuse[i]) begin
          owner_refused_q[PORT_OWNER[i]] <= 1'b1;
        end
      end
    end
  end

  assign own.refused = owner_refused_q;

endmodule
