--timescale 1ns/1ps
rtl/pkg/mbp_pkg.sv
rtl/if/mbp_bank_if.sv
rtl/if/mbp_own_if.sv
rtl/if/mbp_regbus_if.sv
rtl/common/mbp_ram_sp.sv
rtl/dma/mbp_dma_pkg.sv
rtl/dma/mbp_dma_fifo.sv
rtl/dma/mbp_dma_regs.sv
rtl/dma/mbp_dma_fetch.sv
rtl/dma/mbp_dma_plan.sv
rtl/dma/mbp_dma_rd.sv
rtl/dma/mbp_dma_wr.sv
rtl/dma/mbp_dma_bank.sv
rtl/dma/mbp_dma.sv
dv/bind/mbp_dma_chk.sv
dv/bind/mbp_dma_cover.sv
dv/bind/mbp_dma_bind.sv
dv/tb/mbp_tb_pkg.sv
dv/tb/mbp_tb_clkrst.sv
dv/tb/mbp_watchdog.sv
dv/tb/mbp_axi_mem.sv
dv/unit/dma/mbp_dma_tb_bank.sv
dv/unit/dma/tb_mbp_dma.sv
