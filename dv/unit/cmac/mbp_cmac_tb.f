// ============================================================================
// mbp_cmac_tb.f  File list of the MAC datapath testbench
// ============================================================================
rtl/pkg/mbp_pkg.sv
rtl/vseq/mbp_vseq_pkg.sv
rtl/cmac/mbp_cmac_pkg.sv
rtl/if/mbp_bank_if.sv
rtl/if/mbp_code_if.sv
rtl/vlsu/mbp_vlsu.sv
rtl/cmac/mbp_cmac_twiddle.sv
rtl/cmac/mbp_cmac_twiddle_triple.sv
rtl/cmac/mbp_cmac_lane.sv
rtl/cmac/mbp_cmac_demap.sv
rtl/cmac/mbp_cmac_search.sv
rtl/cmac/mbp_cmac_dump.sv
rtl/cmac/mbp_cmac_fifo.sv
rtl/cmac/mbp_cmac.sv
dv/bind/mbp_cmac_chk.sv
dv/bind/mbp_cmac_lane_chk.sv
dv/bind/mbp_cmac_cover.sv
dv/bind/mbp_mac_bind.sv
dv/bind/mbp_vlsu_chk.sv
dv/bind/mbp_vlsu_bind.sv
dv/unit/cmac/mbp_cmac_tb.sv
