// ============================================================================
// mbp_selftest_reg_slave.sv  Small AXI4-Lite register slave for the self-test
// ============================================================================

module mbp_selftest_reg_slave #(
    parameter logic [31:0] ID_VALUE    = 32'h5E1F_7E57,
    parameter int unsigned READY_STALL = 30,
    parameter logic [31:0] SEED_SALT   = 32'h6d62_7052
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] cycle_i,
    input  logic        stall_i,
    input  logic [17:0] awaddr_i,
    input  logic        awvalid_i,
    output logic        awready_o,
    input  logic [31:0] wdata_i,
    input  logic [ 3:0] wstrb_i,
    input  logic        wvalid_i,
    output logic        wready_o,
    output logic [ 1:0] bresp_o,
    output logic        bvalid_o,
    input  logic        bready_i,
    input  logic [17:0] araddr_i,
    input  logic        arvalid_i,
    output logic        arready_o,
    output logic [31:0] rdata_o,
    output logic [ 1:0] rresp_o,
    output logic        rvalid_o,
    input  logic        rready_i
);

  import mbp_tb_pkg::*;

  localparam logic [17:0] ID_ADDR = 18'h2_0000;
  localparam logic [17:0] SCRATCH_ADDR = 18'h2_8000;
  localparam int unsigned SCRATCH_WORDS = 8;

  logic            [31:0] scratch                  [SCRATCH_WORDS];

  // First cycle of each valid and the accepted request of each channel
  longint unsigned        aw_first_cycle = 0;
  longint unsigned        w_first_cycle = 0;
  longint unsigned        ar_first_cycle = 0;
  bit                     aw_waiting = 1'b0;
  bit                     w_waiting = 1'b0;
  bit                     ar_waiting = 1'b0;

  bit                     aw_have = 1'b0;
  bit                     w_have = 1'b0;
  logic            [17:0] aw_addr;
  logic            [31:0] w_data;
  logic            [ 3:0] w_strb;

  bit                     b_pending = 1'b0;
  logic            [ 1:0] b_resp;
  int unsigned            b_wait = 0;
  bit                     r_pending = 1'b0;
  logic            [ 1:0] r_resp;
  logic            [31:0] r_data;
  int unsigned            r_wait = 0;

  logic            [31:0] random_state = SEED_SALT;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit stall();
    return stall_i || (next_random() % 100) < READY_STALL;
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================
  function automatic logic [1:0] decode(input logic [17:0] addr, output int index);
    index = -1;
    if (addr[17:16] != 2'b10) return RESP_DECERR;
    if (addr == ID_ADDR) return RESP_OKAY;
    if (addr >= SCRATCH_ADDR && addr < SCRATCH_ADDR + 18'(4 * SCRATCH_WORDS) && addr[1:0] == 0)
    begin
      index = int'(16'(addr[17:2] - SCRATCH_ADDR[17:2]));
      return RESP_OKAY;
    end
    return RESP_SLVERR;
  endfunction

  function automatic void perform_write();
    int index;
    b_resp = decode(aw_addr, index);
    if (b_resp == RESP_OKAY && w_strb != 4'hF) b_resp = RESP_SLVERR;
    if (b_resp == RESP_OKAY && index >= 0) scratch[index] = w_data;
    b_pending = 1'b1;
    b_wait    = next_random() % 4;
    aw_have   = 1'b0;
    w_have    = 1'b0;
  endfunction

  function automatic void perform_read(input logic [17:0] addr);
    int index;
    r_resp = decode(addr, index);
    r_data = '0;
    if (r_resp == RESP_OKAY) r_data = index >= 0 ? scratch[index] : ID_VALUE;
    r_pending = 1'b1;
    r_wait    = next_random() % 4;
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_waiting = 1'b0;
      w_waiting  = 1'b0;
      ar_waiting = 1'b0;
      aw_have    = 1'b0;
      w_have     = 1'b0;
      b_pending  = 1'b0;
      r_pending  = 1'b0;
      foreach (scratch[index]) scratch[index] = '0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
    end else begin
      if (awvalid_i && !aw_waiting) begin
        aw_first_cycle = cycle_i;
        aw_waiting = 1'b1;
      end
      if (wvalid_i && !w_waiting) begin
        w_first_cycle = cycle_i;
        w_waiting = 1'b1;
      end
      if (arvalid_i && !ar_waiting) begin
        ar_first_cycle = cycle_i;
        ar_waiting = 1'b1;
      end

      if (awvalid_i && awready_o) begin
        aw_have = 1'b1;
        aw_addr = awaddr_i;
        aw_waiting = 1'b0;
      end
      if (wvalid_i && wready_o) begin
        w_have = 1'b1;
        w_data = wdata_i;
        w_strb = wstrb_i;
        w_waiting = 1'b0;
      end
      if (bvalid_o && bready_i) b_pending = 1'b0;
      if (aw_have && w_have && !b_pending) perform_write();

      if (rvalid_o && rready_i) r_pending = 1'b0;
      if (arvalid_i && arready_o) begin
        ar_waiting = 1'b0;
        perform_read(araddr_i);
      end

      awready_o <= !aw_have && !b_pending && !stall();
      wready_o  <= !w_have && !b_pending && !stall();
      arready_o <= !r_pending && !stall();

      if (bvalid_o && !bready_i) begin
        bvalid_o <= 1'b1;
      end else if (b_pending && b_wait == 0) begin
        bvalid_o <= 1'b1;
        bresp_o  <= b_resp;
      end else begin
        bvalid_o <= 1'b0;
        if (b_pending) b_wait--;
      end

      if (rvalid_o && !rready_i) begin
        rvalid_o <= 1'b1;
      end else if (r_pending && r_wait == 0) begin
        rvalid_o <= 1'b1;
        rresp_o  <= r_resp;
        rdata_o  <= r_data;
      end else begin
        rvalid_o <= 1'b0;
        if (r_pending) r_wait--;
      end
    end
  end

endmodule
