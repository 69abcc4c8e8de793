--timescale 1ns/1ps
rtl/pkg/mbp_pkg.sv
rtl/if/mbp_evt_if.sv
rtl/if/mbp_job_if.sv
rtl/if/mbp_irq_if.sv
rtl/if/mbp_regbus_if.sv
rtl/evt/mbp_evt_pkg.sv
rtl/evt/mbp_evt_irq.sv
rtl/evt/mbp_evt_trig.sv
rtl/evt/mbp_evt.sv
dv/bind/mbp_evt_chk.sv
dv/bind/mbp_evt_cover.sv
dv/bind/mbp_evt_bind.sv
dv/bind/mbp_evt_formal_sva.sv
dv/bind/mbp_evt_guard_cover.sv
dv/bind/mbp_evt_formal_bind.sv
dv/tb/mbp_tb_pkg.sv
dv/tb/mbp_tb_clkrst.sv
dv/tb/mbp_watchdog.sv
dv/unit/evt/tb_mbp_evt.sv
