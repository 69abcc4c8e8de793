--timescale 1ns/1ps
rtl/pkg/mbp_pkg.sv
rtl/dfe/mbp_dfe_pkg.sv
rtl/dfe/mbp_dfe_resamp.sv
dv/tb/mbp_tb_pkg.sv
dv/bind/mbp_dfe_resamp_chk.sv
dv/bind/mbp_dfe_resamp_bind.sv
dv/unit/resamp/tb_mbp_dfe_resamp.sv
