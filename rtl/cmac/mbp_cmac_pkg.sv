// ============================================================================
// mbp_cmac_pkg.sv  MAC datapath widths and lane controls
// ============================================================================

package mbp_cmac_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned PROD_W = 2 * IQ_W;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned WIDE_W = TERM_W + 1;
  localparam int unsigned MAG_W = PROD_W;
  localparam int unsigned SUM_W = MAC_ACC_W + 2;
  localparam int unsigned RESULT_SHIFT = IQ_W;
  localparam int unsigned INDEX_W = OFFSET_W;
  localparam int unsigned FIFO_LEVEL_W = $clog2(RESULT_FIFO_DEPTH) + 1;

  // Radix-4 butterflies: W(k), W(2k) and W(3k) of one butterfly per cycle,
  // k below 256, and one quarter scaling on top of the Q15 twiddles
  localparam int unsigned TWIDDLE_READS = 3;
  localparam int unsigned BFLY4_K_W = 8;
  localparam int unsigned BFLY4_SHIFT = RESULT_SHIFT + 1;

  typedef logic signed [IQ_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [MAC_ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [WIDE_W-RESULT_SHIFT:0] round_t;

  localparam acc_t ACC_MAX = {1'b0, {(MAC_ACC_W - 1) {1'b1}}};
  localparam acc_t ACC_MIN = {1'b1, {(MAC_ACC_W - 1) {1'b0}}};

  typedef struct packed {
    logic ovf;
    acc_t value;
  } acc_update_t;

  // A product as two partial products over the low and high halves of y,
  // added in the next stage
  localparam int unsigned HALF_W = IQ_W / 2;

  typedef logic signed [IQ_W+HALF_W:0] low_prod_t;
  typedef logic signed [IQ_W+HALF_W-1:0] high_prod_t;

  typedef struct packed {
    high_prod_t high;
    low_prod_t  low;
  } split_prod_t;

  // a + b or a - b as a carry-select add. A carry-in rides in an extra low
  // bit of both operands, so each half is a single add, and the upper half
  // with carry is its own adder rather than an increment of the other.
  localparam int unsigned SELECT_LOW_W = WIDE_W / 2;
  localparam int unsigned SELECT_HIGH_W = WIDE_W - SELECT_LOW_W;

  function automatic wide_t add_select(input wide_t a, input wide_t b, input logic subtract);
    wide_t                     operand;
    logic  [ SELECT_LOW_W+1:0] low;
    logic  [SELECT_HIGH_W-1:0] high;
    logic  [SELECT_HIGH_W-1:0] high_carried;
    operand = subtract ? ~b : b;
    low = {1'b0, a[SELECT_LOW_W-1:0], subtract} + {1'b0, operand[SELECT_LOW_W-1:0], subtract};
    high = a[WIDE_W-1:SELECT_LOW_W] + operand[WIDE_W-1:SELECT_LOW_W];
    high_carried = SELECT_HIGH_W'(({a[WIDE_W-1:SELECT_LOW_W], 1'b1} +
                                   {operand[WIDE_W-1:SELECT_LOW_W], 1'b1}) >> 1);
    return {low[SELECT_LOW_W+1] ? high_carried : high, low[SELECT_LOW_W:1]};
  endfunction

  // ==========================================================================
  // Soft-bit demapper
  // ==========================================================================

  // Each lane forms four terms. A 64QAM step has two symbols, so lanes 2 and
  // 3 form bits 4 and 5 of the symbols in the lanes two below.
  localparam int unsigned DEMAP_TERMS = 4;
  localparam int unsigned DEMAP_BYTES = MAC_LANES * DEMAP_TERMS;
  localparam int unsigned WORD_BYTES = SAMPLE_W / DEMAP_LLR_W;
  localparam int unsigned WORD_BYTE_W = $clog2(WORD_BYTES);
  localparam int unsigned DEMAP_HELD = WORD_BYTES - 1;
  localparam int unsigned DEMAP_STREAM = DEMAP_BYTES + DEMAP_HELD;
  localparam int unsigned DEMAP_COUNT_W = $clog2(DEMAP_STREAM + 1);
  localparam int unsigned DEMAP_MAG_W = IQ_W + 2;
  localparam logic signed [DEMAP_LLR_W-1:0] LLR_MAX = 8'sd127;

  typedef logic signed [DEMAP_LLR_W-1:0] llr_t;

  // Breakpoint regions of one part: abs(v) above 2a, 4a and 6a
  typedef struct packed {
    logic negative;
    logic above_2;
    logic above_4;
    logic above_6;
  } demap_region_t;

  // Rows of one term c1 w'v + c2 w'a, each a one-hot choice: w'v times 1,
  // 2 or 4, w'v times 2 again or the Q part for BPSK, w'a times 2, 4 or 8,
  // and w'a times 2 or 4. The lower choices take w'v and w'a of the symbol
  // two lanes down.
  typedef struct packed {
    logic       used;
    logic [2:0] part;
    logic       part_lower;
    logic       part_negate;
    logic       part_twice;
    logic       part_other;
    logic [2:0] amp;
    logic [1:0] amp_lower;
    logic       amp_negate;
    logic [1:0] extra;
    logic       extra_lower;
    logic       extra_negate;
  } demap_term_ctl_t;

  // ==========================================================================
  // Lane controls, decoded once from the operation
  // ==========================================================================
  typedef enum logic [2:0] {
    MAC_KIND_CMAC   = 3'd0,
    MAC_KIND_CMUL   = 3'd1,
    MAC_KIND_MAG2   = 3'd2,
    MAC_KIND_SEARCH = 3'd3,
    MAC_KIND_BFLY   = 3'd4,
    MAC_KIND_COPY   = 3'd5,
    MAC_KIND_BFLY4  = 3'd6,
    MAC_KIND_DEMAP  = 3'd7
  } mac_kind_e;

  typedef struct packed {
    mac_kind_e                 kind;
    logic                      accumulate;
    logic                      square;
    logic                      conj;
    logic [VOPND_PSHIFT_W-1:0] shift;
  } mac_ctl_t;

  // Search candidate or running maximum
  typedef struct packed {
    logic [MAG_W-1:0]   magnitude;
    logic [INDEX_W-1:0] index;
  } peak_t;

endpackage
