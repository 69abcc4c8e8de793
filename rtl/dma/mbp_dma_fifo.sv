// ============================================================================
// mbp_dma_fifo.sv  Flop FIFO for the DMA queues
// ============================================================================

module mbp_dma_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             push_i,
    input  logic [WIDTH-1:0] data_i,
    input  logic             pop_i,
    output logic [WIDTH-1:0] data_o,
    output logic             empty_o,
    output logic             full_o
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] entries_q   [DEPTH];
  logic [  PTR_W-1:0] read_ptr_q;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               do_push;
  logic               do_pop;

  assign do_push = push_i && (count_q != COUNT_W'(DEPTH));
  assign do_pop  = pop_i && (count_q != '0);

  // Pointers and level
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      entries_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = entries_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));

endmodule
