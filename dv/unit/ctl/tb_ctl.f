rtl/pkg/mbp_pkg.sv
rtl/if/mbp_regbus_if.sv
rtl/if/mbp_vq_if.sv
rtl/if/mbp_job_if.sv
dv/macro/fakeram7_256x32.sv
dv/macro/fakeram7_2048x39.sv
dv/macro/fakeram_512x8.sv
rtl/common/mbp_ram_sp.sv
rtl/ctl/mbp_ctl_pkg.sv
rtl/ctl/mbp_ctl_decode.sv
rtl/ctl/mbp_ctl_alu.sv
rtl/ctl/mbp_ctl_mul.sv
rtl/ctl/mbp_ctl_div.sv
rtl/ctl/mbp_ctl_regfile.sv
rtl/ctl/mbp_ctl_fetch.sv
rtl/ctl/mbp_ctl_csr.sv
rtl/ctl/mbp_ctl_lsu.sv
rtl/ctl/mbp_ctl_tcm.sv
rtl/ctl/mbp_ctl.sv
dv/bind/mbp_ctl_chk.sv
dv/bind/mbp_ctl_trace.sv
dv/bind/mbp_ctl_cover.sv
dv/bind/mbp_ctl_bind.sv
dv/unit/ctl/tb_ctl_vq.sv
dv/unit/ctl/tb_ctl.sv
