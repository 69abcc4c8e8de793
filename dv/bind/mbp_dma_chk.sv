// ============================================================================
// mbp_dma_chk.sv  DMA master and bank port assertions
// ============================================================================

module mbp_dma_chk
  import mbp_pkg::*;
#(
    parameter int unsigned QUEUES = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Write address, data and response
    input logic [AXI_IDW-1:0] awid,
    input logic [ AXI_AW-1:0] awaddr,
    input logic [        7:0] awlen,
    input logic [        2:0] awsize,
    input logic [        1:0] awburst,
    input logic [        3:0] awcache,
    input logic [        2:0] awprot,
    input logic               awvalid,
    input logic               awready,
    input logic [ AXI_DW-1:0] wdata,
    input logic [       15:0] wstrb,
    input logic               wlast,
    input logic               wvalid,
    input logic               wready,
    input logic               bvalid,
    input logic               bready,

    // Read address and data
    input logic [AXI_IDW-1:0] arid,
    input logic [ AXI_AW-1:0] araddr,
    input logic [        7:0] arlen,
    input logic [        2:0] arsize,
    input logic [        1:0] arburst,
    input logic [        3:0] arcache,
    input logic [        2:0] arprot,
    input logic               arvalid,
    input logic               arready,
    input logic               rvalid,
    input logic               rready,
    input logic               rlast,

    // Bank port and engine state
    input logic bank_req,
    input logic bank_write,
    input logic bank_refused,
    input logic fault,
    input logic running,
    input logic busy,

    // Queue pushes that find their queue full
    input logic [QUEUES-1:0] overflow
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned COUNT_W = 8;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  logic [COUNT_W-1:0] read_outstanding_q;
  logic [COUNT_W-1:0] write_outstanding_q;
  logic [COUNT_W-1:0] write_bursts_owed_q;
  logic [        7:0] owed_len_q          [DMA_MAX_OUTSTANDING*2];
  logic [        3:0] owed_head_q;
  logic [        3:0] owed_tail_q;
  logic [        7:0] w_beat_q;
  logic               ar_done;
  logic               aw_done;
  logic               r_done;
  logic               b_done;
  logic               w_done;
  logic [COUNT_W-1:0] outstanding;
  logic               stopped_q;

  assign ar_done = arvalid && arready;
  assign aw_done = awvalid && awready;
  assign r_done = rvalid && rready && rlast;
  assign b_done = bvalid && bready;
  assign w_done = wvalid && wready;
  assign outstanding = read_outstanding_q + write_outstanding_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_outstanding_q  <= '0;
      write_outstanding_q <= '0;
      write_bursts_owed_q <= '0;
      owed_head_q         <= '0;
      owed_tail_q         <= '0;
      w_beat_q            <= '0;
    end else begin
      read_outstanding_q  <= read_outstanding_q + COUNT_W'(ar_done) - COUNT_W'(r_done);
      write_outstanding_q <= write_outstanding_q + COUNT_W'(aw_done) - COUNT_W'(b_done);
      write_bursts_owed_q <= write_bursts_owed_q + COUNT_W'(aw_done) - COUNT_W'(w_done && wlast);
      if (aw_done) begin
        owed_len_q[owed_tail_q] <= awlen;
        owed_tail_q <= owed_tail_q + 1'b1;
      end
      if (w_done) begin
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
        if (wlast) owed_head_q <= owed_head_q + 1'b1;
      end
    end
  end

  // A fault stops bank steps from the next cycle on
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (!busy) begin
      stopped_q <= 1'b0;
    end else if (fault || bank_refused) begin
      stopped_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // A request waiting in a hard reset cycle is dropped
  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen}
  ))
  else
    mbp_tb_pkg::note_error(
        $sformatf("%m: AR valid or payload changed while waiting at cycle end %0t", $time));

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen}
  ))
  else
    mbp_tb_pkg::note_error(
        $sformatf("%m: AW valid or payload changed while waiting at cycle end %0t", $time));

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else
    mbp_tb_pkg::note_error($sformatf(
                           "%m: W valid or payload changed while waiting at cycle end %0t", $time));

  valid_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !arvalid && !awvalid && !wvalid)
  else mbp_tb_pkg::note_error($sformatf("%m: a valid is high in reset at cycle end %0t", $time));

  // ==========================================================================
  // Burst shape
  // ==========================================================================
  ar_fixed_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arvalid |-> arid == '0 && arsize == 3'd4 && arburst == 2'b01 && arcache == 4'b0011
      && arprot == 3'b000)
  else
    mbp_tb_pkg::note_error(
        $sformatf("%m: AR ID, size, burst, cache or prot is wrong at cycle end %0t", $time));

  aw_fixed_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid |-> awid == '0 && awsize == 3'd4 && awburst == 2'b01 && awcache == 4'b0011
      && awprot == 3'b000)
  else
    mbp_tb_pkg::note_error(
        $sformatf("%m: AW ID, size, burst, cache or prot is wrong at cycle end %0t", $time));

  ar_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> arlen <= 8'd15)
  else
    mbp_tb_pkg::note_error($sformatf("%m: AR burst longer than 16 beats at cycle end %0t", $time));

  aw_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> awlen <= 8'd15)
  else
    mbp_tb_pkg::note_error($sformatf("%m: AW burst longer than 16 beats at cycle end %0t", $time));

  ar_within_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arvalid |-> 32'(araddr[11:0]) + (32'(arlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else mbp_tb_pkg::note_error($sformatf("%m: AR burst crosses 4 KiB at cycle end %0t", $time));

  aw_within_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid |-> 32'(awaddr[11:0]) + (32'(awlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else mbp_tb_pkg::note_error($sformatf("%m: AW burst crosses 4 KiB at cycle end %0t", $time));

  // ==========================================================================
  // Outstanding bursts and write data
  // ==========================================================================
  at_most_eight_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding <= COUNT_W'(DMA_MAX_OUTSTANDING))
  else
    mbp_tb_pkg::note_error($sformatf("%m: more than 8 bursts outstanding at cycle end %0t", $time));

  // The engine buffers no beat ahead of its address, so the allowance is zero
  w_after_its_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid |-> write_bursts_owed_q != '0)
  else mbp_tb_pkg::note_error($sformatf("%m: W beat ahead of its AW at cycle end %0t", $time));

  wlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wvalid |-> wlast == (w_beat_q == owed_len_q[owed_head_q]))
  else
    mbp_tb_pkg::note_error($sformatf("%m: wlast does not mark the last beat at cycle end %0t", $time
                           ));

  quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && $fell(
      busy
  ) |-> outstanding == '0 && write_bursts_owed_q == '0 && !arvalid && !awvalid && !wvalid)
  else
    mbp_tb_pkg::note_error($sformatf(
                           "%m: idle with bursts or beats outstanding at cycle end %0t", $time));

  // ==========================================================================
  // Bank port
  // ==========================================================================
  no_step_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_req |-> running)
  else
    mbp_tb_pkg::note_error($sformatf(
                           "%m: bank step after the engine stopped at cycle end %0t", $time));

  no_write_step_after_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_req && bank_write |-> !stopped_q)
  else
    mbp_tb_pkg::note_error($sformatf("%m: bank write step after a fault at cycle end %0t", $time));

  // ==========================================================================
  // Queues
  // ==========================================================================
  no_queue_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow == '0)
  else
    mbp_tb_pkg::note_error($sformatf("%m: push into a full queue (mask %b)", $sampled(overflow)));

endmodule
