// ============================================================================
// mbp_dfe_out_fifo.sv  Front-end channel output FIFO with flopped head flags
// ============================================================================

// The store decision of a channel starts from this FIFO in every cycle, so
// its empty and full flags and the one-hot bank of its oldest output are
// flops of their own rather than decodes of the level and the read pointer.
// An arriving output is written into the free entry at the write pointer
// whether or not it is stored at once, so the wide entry enables do not wait
// for the decision; only the pointer and the flags do.

module mbp_dfe_out_fifo
  import mbp_pkg::*;
  import mbp_dfe_pkg::*;
#(
    localparam int unsigned PTR_W   = $clog2(OUT_DEPTH),
    localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Write: data_i goes into the free entry, push_i keeps it
    input logic                 write_i,
    input logic                 push_i,
    input dfe_out_t             data_i,
    input logic [NUM_BANKS-1:0] bank_i,

    // Oldest output
    input  logic                 pop_i,
    output dfe_out_t             data_o,
    output logic [NUM_BANKS-1:0] bank_o,
    output logic                 empty_o,
    output logic                 full_o
);

  localparam int unsigned ENTRY_W = $bits(dfe_out_t);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(OUT_DEPTH - 1);
  localparam logic [COUNT_W-1:0] ONE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(OUT_DEPTH);

  logic     [ENTRY_W-1:0]   entries_q   [OUT_DEPTH];
  // Only the bank of the entry behind the head is read
  /* verilator lint_off UNUSEDSIGNAL */
  dfe_out_t                 second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [  PTR_W-1:0]   read_ptr_q;
  logic     [  PTR_W-1:0]   write_ptr_q;
  logic     [  PTR_W-1:0]   read_next;
  logic     [COUNT_W-1:0]   count_q;
  logic     [COUNT_W-1:0]   count_next;
  logic                     empty_q;
  logic                     full_q;
  logic     [NUM_BANKS-1:0] head_bank_q;
  logic     [NUM_BANKS-1:0] head_bank_next;
  logic     [NUM_BANKS-1:0] second_bank;
  logic                     do_push;
  logic                     do_pop;

  assign do_push   = push_i && !full_q;
  assign do_pop    = pop_i && !empty_q;
  assign read_next = (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;

  always_comb begin
    count_next = count_q;
    if (do_push && !do_pop) begin
      count_next = count_q + 1'b1;
    end else if (do_pop && !do_push) begin
      count_next = count_q - 1'b1;
    end
  end

  // The bank of the output behind the head, which becomes the head on a pop
  assign second = dfe_out_t'(entries_q[read_next]);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      second_bank[b] = second.bank == BANK_W'(b);
    end
  end

  // A pop hands the head to the next entry, or to the output written in the
  // same cycle when the head was the only one. An empty FIFO takes the bank
  // of the output written into it. The bank of an empty FIFO is not used.
  always_comb begin
    head_bank_next = head_bank_q;
    if (do_pop) begin
      head_bank_next = (count_q == ONE) ? bank_i : second_bank;
    end else if (empty_q) begin
      head_bank_next = bank_i;
    end
  end

  // Pointers, level and flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      empty_q     <= 1'b1;
      full_q      <= 1'b0;
      head_bank_q <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= read_next;
      end
      count_q     <= count_next;
      empty_q     <= count_next == '0;
      full_q      <= count_next == FULL;
      head_bank_q <= head_bank_next;
    end
  end

  // Storage. The entry at the write pointer is free unless the FIFO is full.
  always_ff @(posedge clk_i) begin
    if (write_i && !full_q) begin
      entries_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = dfe_out_t'(entries_q[read_ptr_q]);
  assign bank_o  = head_bank_q;
  assign empty_o = empty_q;
  assign full_o  = full_q;

endmodule
