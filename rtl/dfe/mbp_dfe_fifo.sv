// ============================================================================
// mbp_dfe_fifo.sv  Flop FIFO with level for the channel queues
// ============================================================================

module mbp_dfe_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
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

  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic [WIDTH-1:0] entries_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [LEVEL_W-1:0] level_q;

  // Pointers and level, with DEPTH a power of two
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      level_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        level_q <= level_q + 1'b1;
      end else if (pop_i && !push_i) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = entries_q[read_ptr_q];
  assign empty_o = level_q == '0;
  assign full_o  = level_q == FULL_LEVEL;

endmodule
