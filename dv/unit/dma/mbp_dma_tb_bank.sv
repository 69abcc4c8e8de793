// ============================================================================
// mbp_dma_tb_bank.sv  Bank port and ownership model for the DMA
// ============================================================================

module mbp_dma_tb_bank
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mbp_bank_if.bank_side port,
    mbp_own_if.xbar       own
);

  typedef logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] row_t;

  // ==========================================================================
  // State
  // ==========================================================================
  logic        [SAMPLE_W-1:0] memory            [NUM_BANKS] [BANK_SAMPLES];
  owner_e                     owner_q           [NUM_BANKS];
  logic        [OFFSET_W-1:0] pointer           [NUM_BANKS];
  bit                         stream_open       [NUM_BANKS];
  bit                         pending_q         [NUM_BANKS];

  // Step presented in the cycle before, now entering its bank
  logic                       enter_req_q;
  logic                       enter_open_q;
  logic                       enter_write_q;
  logic        [  BANK_W-1:0] enter_bank_q;
  logic        [OFFSET_W-1:0] enter_offset_q;
  logic        [         2:0] enter_count_q;
  row_t                       enter_wdata_q;
  logic                       enter_linear_q;

  logic                       refused_q;
  logic                       read_valid_q;
  row_t                       read_data_q;
  logic                       return_valid_q;
  row_t                       return_data_q;

  // Statistics for the tests
  int unsigned                write_steps = 0;
  int unsigned                read_steps = 0;
  int unsigned                refused_steps = 0;

  // Steps accepted after a refused one
  int unsigned                late_accepts = 0;

  initial begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owner_q[bank] = OWNER_DMA;
      pending_q[bank] = 1'b0;
      stream_open[bank] = 1'b0;
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      own.owner[bank]   = owner_q[bank];
      own.pending[bank] = pending_q[bank];
    end
  end

  assign own.refused = '0;

  // ==========================================================================
  // Pipeline
  // ==========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      enter_req_q    <= 1'b0;
      refused_q      <= 1'b0;
      read_valid_q   <= 1'b0;
      return_valid_q <= 1'b0;
    end else begin
      // Entry: ownership and the access itself
      refused_q    <= 1'b0;
      read_valid_q <= 1'b0;
      if (enter_req_q) begin
        if (owner_q[enter_bank_q] != OWNER_DMA) begin
          refused_q <= 1'b1;
          refused_steps++;
        end else begin
          if (refused_steps != 0) late_accepts++;
          serve_step();
        end
      end

      return_valid_q <= read_valid_q;
      return_data_q  <= read_data_q;

      // Presentation
      enter_req_q    <= port.req;
      enter_open_q   <= port.open;
      enter_write_q  <= port.write;
      enter_bank_q   <= port.bank;
      enter_offset_q <= port.desc.offset;
      enter_count_q  <= port.count;
      enter_wdata_q  <= port.wdata;
      enter_linear_q <= port.desc.mode == AMODE_LINEAR && port.desc.stride == STRIDE_W'(1);
    end
  end

  assign port.refused = refused_q;
  assign port.rvalid  = return_valid_q;
  assign port.rcount  = return_valid_q ? 3'd4 : 3'd0;
  assign port.rdata   = return_data_q;

  task automatic serve_step();
    int unsigned bank = 32'(enter_bank_q);
    row_t row;
    if (enter_open_q) begin
      if (!enter_linear_q)
        mbp_tb_pkg::note_error(
            $sformatf("%m: bank %0d opened with a stream other than LINEAR stride 1", bank));
      if (enter_offset_q[1:0] != 2'd0)
        mbp_tb_pkg::note_error($sformatf("%m: bank %0d opened at offset 0x%0h", bank, enter_offset_q
                               ));
      pointer[bank] = enter_offset_q;
      stream_open[bank] = 1'b1;
    end
    if (!stream_open[bank]) begin
      mbp_tb_pkg::note_error($sformatf("%m: step on bank %0d without an open stream", bank));
      return;
    end
    if (enter_count_q != 3'd4) begin
      mbp_tb_pkg::note_error($sformatf("%m: step of %0d samples on bank %0d", enter_count_q, bank));
    end
    for (int lane = 0; lane < SUBBLOCKS; lane++) begin
      int unsigned offset = (32'(pointer[bank]) + lane) % BANK_SAMPLES;
      if (enter_write_q) memory[bank][offset] = enter_wdata_q[lane];
      row[lane] = memory[bank][offset];
    end
    if (enter_write_q) begin
      write_steps++;
    end else begin
      read_steps++;
      read_valid_q <= 1'b1;
      read_data_q  <= row;
    end
    pointer[bank] = OFFSET_W'((32'(pointer[bank]) + 32'(enter_count_q)) % BANK_SAMPLES);
  endtask

  // ==========================================================================
  // Test interface
  // ==========================================================================

  // The new owner is in effect from the next cycle on
  task automatic set_owner(input int unsigned bank, input owner_e owner);
    owner_q[bank] <= owner;
  endtask

  // An ownership command made in the caller's cycle m, shown in flight in
  // m+1 and in effect from m+2. Call it right after a rising edge.
  task automatic command(input int unsigned bank, input owner_e owner);
    if (pending_q[bank]) begin
      mbp_tb_pkg::note_error($sformatf("%m: command on bank %0d while a change is in flight", bank
                             ));
    end
    @(posedge clk_i);
    pending_q[bank] <= 1'b1;
    @(posedge clk_i);
    pending_q[bank] <= 1'b0;
    owner_q[bank]   <= owner;
  endtask

  function automatic void clear_statistics();
    write_steps   = 0;
    read_steps    = 0;
    refused_steps = 0;
    late_accepts  = 0;
  endfunction

endmodule
