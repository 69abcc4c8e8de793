# ============================================================================
# mbp_dfe.sby  Front-end shared-bank store proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 64

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top mbp_dfe_formal_top mbp_pkg.sv mbp_dfe_pkg.sv mbp_regbus_if.sv mbp_own_if.sv mbp_bank_if.sv mbp_evt_if.sv mbp_dma_fifo.sv mbp_dfe_fir.sv mbp_dfe_resamp.sv mbp_dfe_out_fifo.sv mbp_dfe_chan.sv mbp_dfe_regs.sv mbp_dfe.sv mbp_dfe_ref.sv mbp_dfe_props.sv mbp_dfe_props_bind.sv mbp_dfe_formal_top.sv
prep -top mbp_dfe_formal_top
cutpoint w:u_dfe.cfg w:u_dfe.coefs w:u_dfe.count_lo_we w:u_dfe.count_hi_we
cutpoint w:u_dfe.u_chan0.u_fir.result_o w:u_dfe.u_chan1.u_fir.result_o
cutpoint w:u_dfe.u_chan0.u_resamp.*_o w:u_dfe.u_chan1.u_resamp.*_o
memory_map
opt -fast

[files]
../../rtl/pkg/mbp_pkg.sv
../../rtl/dfe/mbp_dfe_pkg.sv
../../rtl/if/mbp_regbus_if.sv
../../rtl/if/mbp_own_if.sv
../../rtl/if/mbp_bank_if.sv
../../rtl/if/mbp_evt_if.sv
../../rtl/dma/mbp_dma_fifo.sv
../../rtl/dfe/mbp_dfe_fir.sv
../../rtl/dfe/mbp_dfe_resamp.sv
../../rtl/dfe/mbp_dfe_out_fifo.sv
../../rtl/dfe/mbp_dfe_chan.sv
../../rtl/dfe/mbp_dfe_regs.sv
../../rtl/dfe/mbp_dfe.sv
mbp_dfe_ref.sv
mbp_dfe_props.sv
mbp_dfe_props_bind.sv
mbp_dfe_formal_top.sv
