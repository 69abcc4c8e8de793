// ============================================================================
// tb_bfm_selftest.f  File list of the model self-test
// ============================================================================
--timescale 1ns/1ps
dv/tb/mbp_tb_pkg.sv
dv/tb/mbp_tb_clkrst.sv
dv/tb/mbp_watchdog.sv
dv/tb/mbp_tb_handshake_checker.sv
dv/tb/mbp_axil_master.sv
dv/tb/mbp_axi_mem.sv
dv/tb/mbp_axis_source.sv
dv/tb/mbp_irq_monitor.sv
dv/tb/selftest/mbp_selftest_axi_master.sv
dv/tb/selftest/mbp_selftest_reg_slave.sv
dv/tb/selftest/tb_bfm_selftest.sv
