// ============================================================================
// mbp_cmac_cover.sv  Test plan cover points of the MAC datapath
// ============================================================================

module mbp_cmac_cover
  import mbp_pkg::*;
  import mbp_vseq_pkg::*;
  import mbp_cmac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic element_i,
    input logic bfly_i,
    input logic quad_i,
    input logic quad_conj_i,
    input logic quad_lane_i,
    input logic push_i,
    input logic full_i,

    // Demapper steps as they enter, with their lane operands
    input logic   demap_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input vstep_t demap_step_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row selects, terms and the packer
    input logic                                                 demap_ctl_valid_i,
    input demap_const_e                                         demap_ctl_const_i,
    input demap_term_ctl_t [    MAC_LANES-1:0][DEMAP_TERMS-1:0] demap_ctl_i,
    input logic                                                 demap_term_valid_i,
    input logic            [    MAC_LANES-1:0][DEMAP_TERMS-1:0] demap_term_used_i,
    input wide_t           [    MAC_LANES-1:0][DEMAP_TERMS-1:0] demap_term_i,
    input logic            [DEMAP_SHIFT_W-1:0]                  demap_term_shift_i,
    input logic                                                 demap_pack_valid_i,
    input logic                                                 demap_pack_last_i,
    input logic            [DEMAP_COUNT_W-1:0]                  demap_pack_total_i
);

  localparam int unsigned HALF_LANES = MAC_LANES / 2;

  // ==========================================================================
  // Butterfly and search
  // ==========================================================================
  cover_bfly_stage :
  cover property (@(posedge clk_i) disable iff (!rst_ni) element_i && bfly_i);

  cover_bfly4_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quad_i);

  cover_bfly4_conj :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quad_conj_i);

  // Three butterflies in a row span two pairs
  cover_bfly4_pairs_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quad_lane_i [* 3]);

  cover_search_push_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && full_i);

  // ==========================================================================
  // Demapper constellations and weights
  // ==========================================================================
  demap_const_e            constellation;
  logic                    weight_b;
  logic         [IQ_W-1:0] weight;

  assign constellation = demap_const_e'(demap_step_i.operand[VOPND_DEMAP_CONST_LSB+:2]);
  assign weight_b      = demap_step_i.use_b;
  assign weight        = demap_step_i.demap_weight;

  cover_demap_bpsk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) demap_i && constellation == DEMAP_BPSK);

  cover_demap_qpsk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) demap_i && constellation == DEMAP_QPSK);

  cover_demap_qam16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) demap_i && constellation == DEMAP_QAM16);

  cover_demap_qam64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) demap_i && constellation == DEMAP_QAM64);

  cover_demap_lane_weight_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) demap_i && weight_b);

  cover_demap_lane_weight_const :
  cover property (@(posedge clk_i) disable iff (!rst_ni) demap_i && !weight_b);

  // Zero and negative weights from B are covered where B arrives
  cover_demap_weight_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) demap_i && !weight_b && weight == '0);

  cover_demap_weight_negative :
  cover property (@(posedge clk_i) disable iff (!rst_ni) demap_i && !weight_b && weight[IQ_W-1]);

  // ==========================================================================
  // Demapper breakpoint regions, from the row selects of the terms
  // ==========================================================================

  // Index 0 is the I part, 1 the Q part. The pieces are those of g, f, h
  // and k in the order of their breakpoints.
  logic [1:0] qam16_inner;
  logic [1:0] qam16_outer;
  logic [1:0] f_1;
  logic [1:0] f_2;
  logic [1:0] f_3;
  logic [1:0] f_4;
  logic [1:0] h_1;
  logic [1:0] h_2;
  logic [1:0] h_3;
  logic [1:0] k_1;
  logic [1:0] k_2;

  always_comb begin
    qam16_inner = '0;
    qam16_outer = '0;
    f_1         = '0;
    f_2         = '0;
    f_3         = '0;
    f_4         = '0;
    h_1         = '0;
    h_2         = '0;
    h_3         = '0;
    k_1         = '0;
    k_2         = '0;
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        demap_term_ctl_t own;
        demap_term_ctl_t upper;
        own   = demap_ctl_i[l][p];
        upper = demap_ctl_i[l][p+2];
        if (demap_ctl_valid_i && own.used && demap_ctl_const_i == DEMAP_QAM16) begin
          qam16_inner[p] |= own.part[0];
          qam16_outer[p] |= own.part[1];
        end
        if (demap_ctl_valid_i && own.used && demap_ctl_const_i == DEMAP_QAM64) begin
          if (l < HALF_LANES) begin
            f_1[p] |= own.part[0] && !own.part_twice;
            f_2[p] |= own.part[1];
            f_3[p] |= own.part_twice;
            f_4[p] |= own.part[2];
          end else begin
            k_1[p] |= own.amp_lower[0];
            k_2[p] |= own.amp_lower[1];
          end
        end
        if (demap_ctl_valid_i && upper.used && demap_ctl_const_i == DEMAP_QAM64) begin
          h_1[p] |= upper.extra[0] && upper.amp[1];
          h_2[p] |= upper.part[0];
          h_3[p] |= upper.amp[2];
        end
      end
    end
  end

  cover_demap_qam16_i_inner :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qam16_inner[0]);

  cover_demap_qam16_i_outer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qam16_outer[0]);

  cover_demap_qam16_q_inner :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qam16_inner[1]);

  cover_demap_qam16_q_outer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qam16_outer[1]);

  cover_demap_qam64_i_f1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_1[0]);

  cover_demap_qam64_i_f2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_2[0]);

  cover_demap_qam64_i_f3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_3[0]);

  cover_demap_qam64_i_f4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_4[0]);

  cover_demap_qam64_q_f1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_1[1]);

  cover_demap_qam64_q_f2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_2[1]);

  cover_demap_qam64_q_f3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_3[1]);

  cover_demap_qam64_q_f4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_4[1]);

  cover_demap_qam64_i_h1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) h_1[0]);

  cover_demap_qam64_i_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) h_2[0]);

  cover_demap_qam64_i_h3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) h_3[0]);

  cover_demap_qam64_q_h1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) h_1[1]);

  cover_demap_qam64_q_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) h_2[1]);

  cover_demap_qam64_q_h3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) h_3[1]);

  cover_demap_qam64_i_k1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) k_1[0]);

  cover_demap_qam64_i_k2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) k_2[0]);

  cover_demap_qam64_q_k1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) k_1[1]);

  cover_demap_qam64_q_k2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) k_2[1]);

  // ==========================================================================
  // Demapper saturation and padding
  // ==========================================================================

  // A term whose shifted value is past 127 or -128 saturates whatever its
  // rounding
  logic saturate_high;
  logic saturate_low;

  always_comb begin
    saturate_high = 1'b0;
    saturate_low  = 1'b0;
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      for (int unsigned u = 0; u < DEMAP_TERMS; u++) begin
        wide_t shifted;
        shifted = demap_term_i[l][u] >>> demap_term_shift_i;
        if (demap_term_valid_i && demap_term_used_i[l][u]) begin
          saturate_high |= shifted > wide_t'(127);
          saturate_low |= shifted < -wide_t'(128);
        end
      end
    end
  end

  cover_demap_saturate_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturate_high);

  cover_demap_saturate_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturate_low);

  // The last word of an operation of LQ bytes, LQ not a multiple of 4
  cover_demap_padded_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      demap_pack_valid_i && demap_pack_last_i && demap_pack_total_i[1:0] != '0);

endmodule
