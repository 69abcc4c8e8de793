rtl/pkg/mbp_pkg.sv
rtl/vseq/mbp_vseq_pkg.sv
rtl/if/mbp_vq_if.sv
rtl/if/mbp_bank_if.sv
rtl/if/mbp_code_if.sv
rtl/if/mbp_regbus_if.sv
rtl/vseq/mbp_vseq.sv
rtl/vseq/mbp_vseq_calendar.sv
rtl/vseq/mbp_vseq_decode.sv
rtl/vseq/mbp_vseq_regs.sv
rtl/vseq/mbp_vseq_step.sv
rtl/vlsu/mbp_vlsu.sv
rtl/calu/mbp_calu.sv
dv/bind/mbp_vseq_chk.sv
dv/bind/mbp_vlsu_chk.sv
dv/bind/mbp_calu_chk.sv
dv/bind/mbp_vseq_retire.sv
dv/bind/mbp_vseq_cover.sv
dv/bind/mbp_alu_bind.sv
dv/bind/mbp_vlsu_bind.sv
dv/unit/calu/mbp_tb_bank_model.sv
dv/unit/calu/mbp_calu_tb.sv
