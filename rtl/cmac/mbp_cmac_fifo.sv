// ============================================================================
// mbp_cmac_fifo.sv  SEARCH result FIFO and its registers
// ============================================================================

module mbp_cmac_fifo
  import mbp_pkg::*;
  import mbp_cmac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  push_i,
    input peak_t peak_i,

    // Register access, rdata in the next cycle
    input  logic               reg_req_i,
    input  logic               reg_we_i,
    input  logic [PAGE_AW-1:0] reg_offset_i,
    input  logic [   XLEN-1:0] reg_wdata_i,
    output logic               reg_hit_o,
    output logic [   XLEN-1:0] reg_rdata_o,

    output logic [FIFO_LEVEL_W-1:0] level_o,
    output logic                    overflow_o,
    output logic                    dropped_o
);

  localparam int unsigned PTR_W = $clog2(RESULT_FIFO_DEPTH);
  localparam int unsigned STATUS_LEVEL_LSB = 0;
  localparam int unsigned STATUS_OVERFLOW = 8;

  // ==========================================================================
  // Storage
  // ==========================================================================
  peak_t                    entry_q        [RESULT_FIFO_DEPTH];
  logic  [       PTR_W-1:0] rd_q;
  logic  [       PTR_W-1:0] wr_q;
  logic  [FIFO_LEVEL_W-1:0] level_q;
  logic                     overflow_q;
  logic                     empty;
  logic                     full;
  logic                     pop;
  logic                     push_ok;
  logic                     overflow_clear;
  peak_t                    head;

  assign empty = (level_q == '0);
  assign full = (level_q == FIFO_LEVEL_W'(RESULT_FIFO_DEPTH));
  assign head = empty ? '0 : entry_q[rd_q];

  assign reg_hit_o = (reg_offset_i == VMAC_RES_MAX) || (reg_offset_i == VMAC_RES_INDEX) ||
                     (reg_offset_i == VMAC_RES_STATUS);

  // A pop in the push cycle frees the entry the push needs
  assign pop = reg_req_i && !reg_we_i && (reg_offset_i == VMAC_RES_INDEX) && !empty;
  assign push_ok = push_i && (!full || pop);
  assign dropped_o = push_i && !push_ok;
  assign overflow_clear = reg_req_i && reg_we_i && (reg_offset_i == VMAC_RES_STATUS) &&
                          reg_wdata_i[STATUS_OVERFLOW];

  always_ff @(posedge clk_i) begin
    if (push_ok) entry_q[wr_q] <= peak_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_q       <= '0;
      wr_q       <= '0;
      level_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      rd_q       <= rd_q + PTR_W'(pop);
      wr_q       <= wr_q + PTR_W'(push_ok);
      level_q    <= level_q + FIFO_LEVEL_W'(push_ok) - FIFO_LEVEL_W'(pop);
      overflow_q <= dropped_o || (overflow_q && !overflow_clear);
    end
  end

  assign level_o    = level_q;
  assign overflow_o = overflow_q;

  // ==========================================================================
  // Register reads
  // ==========================================================================
  logic [XLEN-1:0] read_value;

  always_comb begin
    read_value = '0;
    case (reg_offset_i)
      VMAC_RES_MAX:   read_value = XLEN'(head.magnitude);
      VMAC_RES_INDEX: read_value = XLEN'(head.index);
      VMAC_RES_STATUS: begin
        read_value[STATUS_LEVEL_LSB+:FIFO_LEVEL_W] = level_q;
        read_value[STATUS_OVERFLOW]                = overflow_q;
      end
      default:        ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reg_rdata_o <= '0;
    end else begin
      reg_rdata_o <= (reg_req_i && !reg_we_i && reg_hit_o) ? read_value : '0;
    end
  end

endmodule
