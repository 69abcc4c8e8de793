// ============================================================================
// mbp_top_tb.f  File list of the top-level testbench with its checkers
// ============================================================================
--timescale 1ns/1ps
-f rtl/mbp.f
dv/macro/fakeram7_256x32.sv
dv/macro/fakeram7_2048x39.sv
dv/macro/fakeram_512x8.sv
dv/bind/mbp_ctl_chk.sv
dv/bind/mbp_ctl_trace.sv
dv/bind/mbp_ctl_cover.sv
dv/bind/mbp_ctl_bind.sv
dv/bind/mbp_vseq_chk.sv
dv/bind/mbp_vseq_retire.sv
dv/bind/mbp_vlsu_chk.sv
dv/bind/mbp_calu_chk.sv
dv/bind/mbp_vseq_cover.sv
dv/bind/mbp_alu_bind.sv
dv/bind/mbp_vlsu_bind.sv
dv/bind/mbp_alu_steps.sv
dv/bind/mbp_cmac_chk.sv
dv/bind/mbp_cmac_lane_chk.sv
dv/bind/mbp_cmac_cover.sv
dv/bind/mbp_mac_bind.sv
dv/bind/mbp_vseq_formal_sva.sv
dv/bind/mbp_vseq_formal_bind.sv
dv/bind/mbp_xbar_chk.sv
dv/bind/mbp_mem_chk.sv
dv/bind/mbp_xbar_cover.sv
dv/bind/mbp_agen_cover.sv
dv/bind/mbp_xbar_bind.sv
dv/bind/mbp_xbar_formal_sva.sv
dv/bind/mbp_xbar_formal_bind.sv
dv/bind/mbp_dma_chk.sv
dv/bind/mbp_dma_cover.sv
dv/bind/mbp_dma_bind.sv
dv/bind/mbp_dfe_chk.sv
dv/bind/mbp_dfe_cover.sv
dv/bind/mbp_dfe_bind.sv
dv/bind/mbp_dfe_store_chk.sv
dv/bind/mbp_dfe_resamp_chk.sv
dv/bind/mbp_dfe_resamp_bind.sv
dv/formal/mbp_dfe_ref.sv
dv/bind/mbp_dfe_formal_sva.sv
dv/bind/mbp_dfe_formal_bind.sv
dv/bind/mbp_dfe_share_sva.sv
dv/bind/mbp_dfe_group_cover.sv
dv/bind/mbp_dfe_share_bind.sv
dv/bind/mbp_evt_chk.sv
dv/bind/mbp_evt_cover.sv
dv/bind/mbp_evt_bind.sv
dv/bind/mbp_evt_formal_sva.sv
dv/bind/mbp_evt_guard_cover.sv
dv/bind/mbp_evt_formal_bind.sv
dv/bind/mbp_cgen_chk.sv
dv/bind/mbp_cgen_ctx_chk.sv
dv/bind/mbp_cgen_cover.sv
dv/bind/mbp_cgen_bind.sv
dv/bind/mbp_code_chk.sv
dv/bind/mbp_vlsu_cover.sv
dv/bind/mbp_code_bind.sv
dv/bind/mbp_regdec_cover.sv
dv/bind/mbp_job_cover.sv
dv/bind/mbp_top_cover_bind.sv
-f dv/tb/mbp_tb.f
dv/bind/mbp_core_clock.sv
dv/bind/mbp_dfe_trace.sv
