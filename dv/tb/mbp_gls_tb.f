// ============================================================================
// mbp_gls_tb.f  Top-level testbench around a synthesized netlist
// ============================================================================
--timescale 1ns/1ps
+define+MBP_GLS
dv/macro/fakeram7_256x32.sv
dv/macro/fakeram7_2048x39.sv
dv/macro/fakeram_512x8.sv
dv/tb/mbp_tb_known_checker.sv
-f dv/tb/mbp_tb.f
dv/bind/mbp_core_clock.sv
