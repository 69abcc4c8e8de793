// ============================================================================
// mbp_vseq_pkg.sv  Step records between sequencer and datapath
// ============================================================================

package mbp_vseq_pkg;
  import mbp_pkg::*;

  // ==========================================================================
  // Pipeline offsets from the decision cycle of a step
  // ==========================================================================

  // A step is decided in cycle t and presented at the read ports in t+1
  localparam int unsigned ALU_STORE_LAT = 7;
  localparam int unsigned ALU_UPDATE_LAT = 6;
  localparam int unsigned ALU_DUMP_LAT = 10;
  localparam int unsigned MAC_STORE_LAT = 9;
  localparam int unsigned MAC_UPDATE_LAT = 7;
  localparam int unsigned MAC_DUMP_LAT = 11;
  localparam int unsigned MAC_BFLY4_STORE_LAT = 11;
  localparam int unsigned MAC_DEMAP_STORE_LAT = 12;

  localparam int unsigned COUNT_W = 5;
  localparam int unsigned DUMP_ENTRIES = 16;
  localparam int unsigned DUMP_W = ALU_ACC_W + 2;
  localparam int unsigned RETIRE_DEPTH = 32;

  // Retire within UPDATE_LAT + k cycles of the start, k below EARLY_W
  localparam int unsigned EARLY_W = 4;

  // Butterfly operand fields
  localparam int unsigned TWIDDLE_AW = 9;
  localparam int unsigned BFLY_BASE_LSB = 16;
  localparam int unsigned BFLY_STAGE_MAX = 9;
  localparam int unsigned BFLY_PER_STEP = SUBBLOCKS / 2;
  localparam int unsigned BFLY4_STAGE_MAX = 8;
  localparam int unsigned PAIRED_LOG_MIN = 2;
  localparam int unsigned PAIRED_LOG_MAX = OFFSET_W - 1;

  // ==========================================================================
  // Codes of one step, element position by accumulator
  // ==========================================================================
  typedef code_t [CHIPS_PER_STEP-1:0][ALU_ACCS-1:0] step_codes_t;

  // ==========================================================================
  // Step record, built in the decision cycle
  // ==========================================================================
  typedef struct packed {
    logic                       valid;
    logic [ITCM_AW-1:0]         pc;
    logic [6:0]                 op;
    load_mode_e                 mode;
    code_src_e                  csrc;
    logic                       conj;
    logic [2:0]                 count;
    logic                       first;
    logic                       last;
    logic                       clear;
    logic                       use_b;
    logic                       store;
    logic                       dump;
    logic                       dump_open;
    logic [CTX_W-1:0]           dump_acc;
    logic [ALU_ACCS-1:0]        acc_en;
    logic [1:0]                 log_c;
    logic [POST_SHIFT_W-1:0]    shift;
    logic [ALU_ACCS*CODE_W-1:0] code_instr;
    logic [CTX_W-1:0]           ctx_base;
    logic [VOPND_THR_W-1:0]     operand;
    logic [VLEN_W-1:0]          index;
    logic [TWIDDLE_AW-1:0]      bfly_base;
    logic [DEMAP_AMP_W-1:0]     demap_amp;
    logic [DEMAP_SHIFT_W-1:0]   demap_shift;
    logic [IQ_W-1:0]            demap_weight;
    logic [BANK_W-1:0]          bank_a;
    logic [BANK_W-1:0]          bank_b;
    logic [BANK_W-1:0]          bank_s;
    stream_desc_t               desc_a;
    stream_desc_t               desc_b;
    stream_desc_t               desc_s;
  } vstep_t;

  // Store step toward the S port
  typedef struct packed {
    logic                               valid;
    logic                               open;
    logic [2:0]                         count;
    logic [ITCM_AW-1:0]                 pc;
    logic [BANK_W-1:0]                  bank;
    stream_desc_t                       desc;
    logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] data;
  } vstore_t;

  // ==========================================================================
  // Sequencer configuration and head decode
  // ==========================================================================
  typedef struct packed {
    logic [XLEN-1:0]  desc_a0;
    logic [XLEN-1:0]  desc_a1;
    logic [XLEN-1:0]  desc_b0;
    logic [XLEN-1:0]  desc_b1;
    logic [XLEN-1:0]  desc_s0;
    logic [XLEN-1:0]  desc_s1;
    logic [XLEN-1:0]  post;
    logic [XLEN-1:0]  code;
    logic [CTX_W-1:0] ctx_base;
    logic [XLEN-1:0]  demap_scale;
    logic [IQ_W-1:0]  demap_weight;
  } vcfg_t;

  // Operation decoded one cycle ahead of its start
  typedef struct packed {
    logic               is_cfg;
    logic               bcast;
    logic               elem;
    logic               use_b;
    logic               use_s;
    logic               dumps;
    logic               cfg_err;
    logic [1:0]         log_e;
    logic [2:0]         log_k;
    logic [1:0]         log_c;
    logic [COUNT_W-1:0] first_store;
    logic [COUNT_W-1:0] dump_len;
    logic               bfly4;
    logic               demap;
    logic [EARLY_W-1:0] retire_early;
  } vinfo_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // log2 of the elements per cycle that a stream allows. A paired stream
  // serves BFLY4 alone, whose rate is fixed, so its stride field is read
  // here as in any other mode and the record's log_c stays as before.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] stream_log_rate(input stream_desc_t desc);
    if (desc.mode == AMODE_BITREV) return 2'd0;
    if (desc.stride[0]) return 2'd2;
    if (desc.stride[1]) return 2'd1;
    return 2'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor of a stream from its two configuration words, and its rules
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stream_desc_t make_desc(input logic [XLEN-1:0] word0,
                                             input logic [XLEN-1:0] word1);
    stream_desc_t desc;
    desc.offset = word0[DESC0_OFFSET_LSB+:OFFSET_W];
    desc.stride = word0[DESC0_STRIDE_LSB+:STRIDE_W];
    desc.mode   = amode_e'(word0[DESC0_MODE_LSB+:2]);
    desc.cbase  = word1[DESC1_CBASE_LSB+:OFFSET_W];
    desc.clen   = word1[DESC1_CLEN_LSB+:CLEN_W];
    desc.span   = word1[DESC1_SPAN_LSB+:SPAN_W];
    return desc;
  endfunction

  function automatic logic desc_bad(input stream_desc_t desc);
    logic [  OFFSET_W:0] circ_end;
    logic [STRIDE_W-1:0] stride_abs;
    logic [  CLEN_W+1:0] stride_x4;
    circ_end   = {1'b0, desc.cbase} + (OFFSET_W + 1)'(desc.clen);
    stride_abs = desc.stride[STRIDE_W-1] ? -desc.stride : desc.stride;
    stride_x4  = (CLEN_W + 2)'(stride_abs) << 2;
    case (desc.mode)
      AMODE_LINEAR: return 1'b0;
      AMODE_CIRC:
      return (desc.cbase[1:0] != 2'd0) || (desc.clen[1:0] != 2'd0) ||
             ((CLEN_W + 1)'(desc.cbase) + (CLEN_W + 1)'(desc.clen) > (CLEN_W + 1)'(BANK_SAMPLES)) ||
             (desc.offset < desc.cbase) || ({1'b0, desc.offset} >= circ_end) ||
             (stride_x4 > (CLEN_W + 2)'(desc.clen));
      AMODE_BITREV: return (desc.span == '0) || (desc.span > SPAN_W'(OFFSET_W));
      AMODE_PAIRED:
      return (desc.span < SPAN_W'(PAIRED_LOG_MIN)) || (desc.span > SPAN_W'(PAIRED_LOG_MAX));
      default: return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SAMPLE_W-1:0] sat_pack(input logic signed [DUMP_W-1:0] re,
                                                   input logic signed [DUMP_W-1:0] im);
    logic [IQ_W-1:0] sat_re;
    logic [IQ_W-1:0] sat_im;
    sat_re = (re > DUMP_W'(32767)) ? 16'h7fff : (re < -DUMP_W'(32768)) ? 16'h8000 : re[IQ_W-1:0];
    sat_im = (im > DUMP_W'(32767)) ? 16'h7fff : (im < -DUMP_W'(32768)) ? 16'h8000 : im[IQ_W-1:0];
    return {sat_re, sat_im};
  endfunction

endpackage
