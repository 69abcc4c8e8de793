// ============================================================================
// mbp_selftest_axi_master.sv  AXI4 burst driver for the model self-test
// ============================================================================

module mbp_selftest_axi_master #(
    parameter logic [31:0] SEED_SALT = 32'h6d62_7041
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic [  3:0] awid_o,
    output logic [ 31:0] awaddr_o,
    output logic [  7:0] awlen_o,
    output logic [  2:0] awsize_o,
    output logic [  1:0] awburst_o,
    output logic [  3:0] awcache_o,
    output logic [  2:0] awprot_o,
    output logic         awvalid_o,
    input  logic         awready_i,
    output logic [127:0] wdata_o,
    output logic [ 15:0] wstrb_o,
    output logic         wlast_o,
    output logic         wvalid_o,
    input  logic         wready_i,
    input  logic [  3:0] bid_i,
    input  logic [  1:0] bresp_i,
    input  logic         bvalid_i,
    output logic         bready_o,
    output logic [  3:0] arid_o,
    output logic [ 31:0] araddr_o,
    output logic [  7:0] arlen_o,
    output logic [  2:0] arsize_o,
    output logic [  1:0] arburst_o,
    output logic [  3:0] arcache_o,
    output logic [  2:0] arprot_o,
    output logic         arvalid_o,
    input  logic         arready_i,
    input  logic [  3:0] rid_i,
    input  logic [127:0] rdata_i,
    input  logic [  1:0] rresp_i,
    input  logic         rlast_i,
    input  logic         rvalid_i,
    output logic         rready_o
);

  typedef struct packed {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } address_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } beat_t;

  typedef struct packed {
    logic [3:0]   id;
    logic [127:0] data;
    logic [1:0]   resp;
    logic         last;
  } response_t;

  // ==========================================================================
  // Settings, queues and counters
  // ==========================================================================
  int unsigned        valid_gap = 0;
  int unsigned        ready_stall = 0;
  bit                 hold_b = 1'b0;
  bit                 hold_r = 1'b0;

  address_t           aw_queue                 [$];
  address_t           ar_queue                 [$];
  beat_t              w_queue                  [$];
  response_t          b_received               [$];
  response_t          r_received               [$];

  int unsigned        writes_issued = 0;
  int unsigned        reads_issued = 0;
  int unsigned        read_bursts_done = 0;

  logic        [31:0] random_state = SEED_SALT;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit draw(input int unsigned percent);
    if (percent == 0) return 1'b0;
    return (next_random() % 100) < percent;
  endfunction

  // Reference data of beat k of a burst
  function automatic logic [127:0] pattern(input logic [31:0] addr, input logic [31:0] tag);
    return {addr ^ tag, ~addr, addr + tag, tag ^ 32'h5A5A_0000};
  endfunction

  // ==========================================================================
  // Channel drivers
  // ==========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_queue.delete();
      ar_queue.delete();
      w_queue.delete();
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
      arvalid_o <= 1'b0;
      bready_o  <= 1'b0;
      rready_o  <= 1'b0;
    end else begin
      if (awvalid_o && awready_i) void'(aw_queue.pop_front());
      if (wvalid_o && wready_i) void'(w_queue.pop_front());
      if (arvalid_o && arready_i) void'(ar_queue.pop_front());
      if (bvalid_i && bready_o) b_received.push_back('{bid_i, '0, bresp_i, 1'b1});
      if (rvalid_i && rready_o) begin
        r_received.push_back('{rid_i, rdata_i, rresp_i, rlast_i});
        if (rlast_i) read_bursts_done++;
      end

      if (!(awvalid_o && !awready_i)) begin
        if (aw_queue.size() > 0 && !draw(valid_gap)) begin
          awvalid_o <= 1'b1;
          {awid_o, awaddr_o, awlen_o, awsize_o, awburst_o} <= aw_queue[0];
        end else begin
          awvalid_o <= 1'b0;
        end
      end

      if (!(wvalid_o && !wready_i)) begin
        if (w_queue.size() > 0 && !draw(valid_gap)) begin
          wvalid_o <= 1'b1;
          {wdata_o, wstrb_o, wlast_o} <= w_queue[0];
        end else begin
          wvalid_o <= 1'b0;
        end
      end

      if (!(arvalid_o && !arready_i)) begin
        if (ar_queue.size() > 0 && !draw(valid_gap)) begin
          arvalid_o <= 1'b1;
          {arid_o, araddr_o, arlen_o, arsize_o, arburst_o} <= ar_queue[0];
        end else begin
          arvalid_o <= 1'b0;
        end
      end

      bready_o <= !hold_b && !draw(ready_stall);
      rready_o <= !hold_r && !draw(ready_stall);
    end
  end

  assign awcache_o = 4'b0011;
  assign awprot_o  = 3'b000;
  assign arcache_o = 4'b0011;
  assign arprot_o  = 3'b000;

  // ==========================================================================
  // Test interface
  // ==========================================================================

  // Sends beats beats with wlast on beat last_beat, for bursts that break the
  // protocol on purpose
  task automatic write_burst_raw(
      input logic [31:0] addr, input logic [7:0] len, input logic [31:0] tag,
      input logic [15:0] strb, input int unsigned beats, input int unsigned last_beat,
      input logic [2:0] size = 3'd4, input logic [1:0] burst = 2'b01, input logic [3:0] id = 4'd0);
    aw_queue.push_back('{id, addr, len, size, burst});
    for (int unsigned beat = 0; beat < beats; beat++) begin
      w_queue.push_back('{pattern(addr + 16 * beat, tag), strb, beat == last_beat});
    end
    writes_issued++;
  endtask

  task automatic write_burst(input logic [31:0] addr, input logic [7:0] len, input logic [31:0] tag,
                             input logic [15:0] strb = '1);
    write_burst_raw(addr, len, tag, strb, 32'(len) + 1, 32'(len));
  endtask

  task automatic read_burst(input logic [31:0] addr, input logic [7:0] len,
                            input logic [3:0] id = 4'd0, input logic [2:0] size = 3'd4,
                            input logic [1:0] burst = 2'b01);
    ar_queue.push_back('{id, addr, len, size, burst});
    reads_issued++;
  endtask

  task automatic wait_done(input int unsigned timeout_cycles = 20000);
    repeat (timeout_cycles) begin
      @(posedge clk_i);
      if (b_received.size() >= writes_issued && read_bursts_done >= reads_issued &&
          aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0) begin
        return;
      end
    end
    mbp_tb_pkg::note_error($sformatf(
                           "%m: %0d of %0d writes and %0d of %0d reads done after %0d cycles",
                           b_received.size(),
                           writes_issued,
                           read_bursts_done,
                           reads_issued,
                           timeout_cycles
                           ));
  endtask

  function automatic void clear_received();
    b_received.delete();
    r_received.delete();
    writes_issued    = 0;
    reads_issued     = 0;
    read_bursts_done = 0;
  endfunction

endmodule
