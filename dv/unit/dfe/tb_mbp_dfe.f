--timescale 1ns/1ps
rtl/pkg/mbp_pkg.sv
rtl/dfe/mbp_dfe_pkg.sv
rtl/if/mbp_bank_if.sv
rtl/if/mbp_own_if.sv
rtl/dma/mbp_dma_fifo.sv
rtl/dfe/mbp_dfe_fir.sv
rtl/dfe/mbp_dfe_resamp.sv
rtl/dfe/mbp_dfe_out_fifo.sv
rtl/dfe/mbp_dfe_chan.sv
dv/tb/mbp_tb_pkg.sv
dv/bind/mbp_dfe_chk.sv
dv/bind/mbp_dfe_cover.sv
dv/bind/mbp_dfe_bind.sv
dv/formal/mbp_dfe_ref.sv
dv/bind/mbp_dfe_formal_sva.sv
dv/bind/mbp_dfe_formal_bind.sv
dv/unit/dfe/tb_mbp_dfe.sv
