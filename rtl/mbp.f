// ============================================================================
// mbp.f  File list of the default build
// ============================================================================
rtl/pkg/mbp_pkg.sv
rtl/ctl/mbp_ctl_pkg.sv
rtl/cgen/mbp_cgen_pkg.sv
rtl/dma/mbp_dma_pkg.sv
rtl/evt/mbp_evt_pkg.sv
rtl/vseq/mbp_vseq_pkg.sv
rtl/cmac/mbp_cmac_pkg.sv
rtl/xbar/mbp_xbar_pkg.sv
rtl/dfe/mbp_dfe_pkg.sv
rtl/if/mbp_bank_if.sv
rtl/if/mbp_code_if.sv
rtl/if/mbp_evt_if.sv
rtl/if/mbp_irq_if.sv
rtl/if/mbp_job_if.sv
rtl/if/mbp_lane_if.sv
rtl/if/mbp_own_if.sv
rtl/if/mbp_regbus_if.sv
rtl/if/mbp_vq_if.sv
rtl/common/mbp_ram_sp.sv
rtl/ctl/mbp_ctl.sv
rtl/ctl/mbp_ctl_alu.sv
rtl/ctl/mbp_ctl_csr.sv
rtl/ctl/mbp_ctl_decode.sv
rtl/ctl/mbp_ctl_div.sv
rtl/ctl/mbp_ctl_fetch.sv
rtl/ctl/mbp_ctl_lsu.sv
rtl/ctl/mbp_ctl_mul.sv
rtl/ctl/mbp_ctl_regfile.sv
rtl/ctl/mbp_ctl_tcm.sv
rtl/vseq/mbp_vseq.sv
rtl/vseq/mbp_vseq_calendar.sv
rtl/vseq/mbp_vseq_decode.sv
rtl/vseq/mbp_vseq_regs.sv
rtl/vseq/mbp_vseq_step.sv
rtl/vlsu/mbp_vlsu.sv
rtl/calu/mbp_alu_cluster.sv
rtl/calu/mbp_calu.sv
rtl/cmac/mbp_mac_cluster.sv
rtl/cmac/mbp_cmac.sv
rtl/cmac/mbp_cmac_lane.sv
rtl/cmac/mbp_cmac_demap.sv
rtl/cmac/mbp_cmac_search.sv
rtl/cmac/mbp_cmac_dump.sv
rtl/cmac/mbp_cmac_fifo.sv
rtl/cmac/mbp_cmac_twiddle.sv
rtl/cmac/mbp_cmac_twiddle_triple.sv
rtl/mem/mbp_mem.sv
rtl/mem/mbp_mem_agen.sv
rtl/mem/mbp_mem_bank.sv
rtl/xbar/mbp_xbar.sv
rtl/xbar/mbp_xbar_regs.sv
rtl/dma/mbp_dma.sv
rtl/dma/mbp_dma_bank.sv
rtl/dma/mbp_dma_fetch.sv
rtl/dma/mbp_dma_fifo.sv
rtl/dma/mbp_dma_host.sv
rtl/dma/mbp_dma_mbx.sv
rtl/dma/mbp_dma_plan.sv
rtl/dma/mbp_dma_rd.sv
rtl/dma/mbp_dma_regs.sv
rtl/dma/mbp_dma_wr.sv
rtl/dfe/mbp_dfe.sv
rtl/dfe/mbp_dfe_out_fifo.sv
rtl/dfe/mbp_dfe_chan.sv
rtl/dfe/mbp_dfe_fir.sv
rtl/dfe/mbp_dfe_resamp.sv
rtl/dfe/mbp_dfe_regs.sv
rtl/evt/mbp_evt.sv
rtl/evt/mbp_evt_irq.sv
rtl/evt/mbp_evt_trig.sv
rtl/cgen/mbp_cgen.sv
rtl/cgen/mbp_cgen_ctx.sv
rtl/cgen/mbp_cgen_jump.sv
rtl/top/mbp_glb.sv
rtl/top/mbp_regdec.sv
rtl/top/mbp_top.sv
