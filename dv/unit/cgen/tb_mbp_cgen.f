--timescale 1ns/1ps
rtl/pkg/mbp_pkg.sv
rtl/cgen/mbp_cgen_pkg.sv
rtl/if/mbp_code_if.sv
rtl/if/mbp_regbus_if.sv
rtl/cgen/mbp_cgen_ctx.sv
rtl/cgen/mbp_cgen_jump.sv
rtl/cgen/mbp_cgen.sv
dv/bind/mbp_cgen_chk.sv
dv/bind/mbp_cgen_ctx_chk.sv
dv/bind/mbp_cgen_cover.sv
dv/bind/mbp_cgen_bind.sv
dv/tb/mbp_tb_pkg.sv
dv/tb/mbp_tb_clkrst.sv
dv/tb/mbp_watchdog.sv
dv/unit/cgen/tb_mbp_cgen.sv
