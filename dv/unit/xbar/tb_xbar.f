--timescale 1ns/1ps
rtl/pkg/mbp_pkg.sv
rtl/if/mbp_bank_if.sv
rtl/if/mbp_own_if.sv
rtl/if/mbp_regbus_if.sv
rtl/common/mbp_ram_sp.sv
dv/macro/fakeram7_256x32.sv
rtl/xbar/mbp_xbar_pkg.sv
rtl/xbar/mbp_xbar_regs.sv
rtl/xbar/mbp_xbar.sv
rtl/mem/mbp_mem_agen.sv
rtl/mem/mbp_mem_bank.sv
rtl/mem/mbp_mem.sv
dv/tb/mbp_tb_pkg.sv
dv/tb/mbp_tb_clkrst.sv
dv/tb/mbp_watchdog.sv
dv/bind/mbp_xbar_chk.sv
dv/bind/mbp_mem_chk.sv
dv/bind/mbp_xbar_cover.sv
dv/bind/mbp_agen_cover.sv
dv/bind/mbp_xbar_bind.sv
dv/bind/mbp_xbar_formal_sva.sv
dv/bind/mbp_xbar_formal_bind.sv
dv/unit/xbar/tb_xbar.sv
