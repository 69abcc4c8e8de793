// ============================================================================
// mbp_tb.f  File list of the top-level testbench
// ============================================================================
--timescale 1ns/1ps
+incdir+dv/tests/cases
dv/tb/mbp_tb_pkg.sv
dv/tb/mbp_tb_clkrst.sv
dv/tb/mbp_watchdog.sv
dv/tb/mbp_tb_handshake_checker.sv
dv/tb/mbp_tb_reset_checker.sv
dv/tb/mbp_axil_master.sv
dv/tb/mbp_axi_mem.sv
dv/tb/mbp_axis_source.sv
dv/tb/mbp_irq_monitor.sv
dv/tb/mbp_tb_top.sv
