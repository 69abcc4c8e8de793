# ============================================================================
# mbp_vseq.sby  ALU sequencer vector queue proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top mbp_vseq_formal_top mbp_pkg.sv mbp_vseq_pkg.sv mbp_regbus_if.sv mbp_vq_if.sv mbp_vseq.sv mbp_vseq_calendar.sv mbp_vseq_decode.sv mbp_vseq_regs.sv mbp_vseq_step.sv mbp_vseq_props.sv mbp_vseq_props_bind.sv mbp_vseq_formal_top.sv
prep -top mbp_vseq_formal_top
memory_map
opt -fast

[files]
../../rtl/pkg/mbp_pkg.sv
../../rtl/vseq/mbp_vseq_pkg.sv
../../rtl/if/mbp_regbus_if.sv
../../rtl/if/mbp_vq_if.sv
../../rtl/vseq/mbp_vseq.sv
../../rtl/vseq/mbp_vseq_calendar.sv
../../rtl/vseq/mbp_vseq_decode.sv
../../rtl/vseq/mbp_vseq_regs.sv
../../rtl/vseq/mbp_vseq_step.sv
mbp_vseq_props.sv
mbp_vseq_props_bind.sv
mbp_vseq_formal_top.sv
