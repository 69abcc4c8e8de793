# ============================================================================
# mbp_xbar.sby  Crossbar ownership table and read return proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top mbp_xbar_formal_top mbp_pkg.sv mbp_xbar_pkg.sv mbp_regbus_if.sv mbp_own_if.sv mbp_bank_if.sv mbp_xbar_regs.sv mbp_xbar.sv mbp_xbar_props.sv mbp_xbar_props_bind.sv mbp_xbar_formal_top.sv
prep -top mbp_xbar_formal_top

[files]
../../rtl/pkg/mbp_pkg.sv
../../rtl/xbar/mbp_xbar_pkg.sv
../../rtl/if/mbp_regbus_if.sv
../../rtl/if/mbp_own_if.sv
../../rtl/if/mbp_bank_if.sv
../../rtl/xbar/mbp_xbar_regs.sv
../../rtl/xbar/mbp_xbar.sv
mbp_xbar_props.sv
mbp_xbar_props_bind.sv
mbp_xbar_formal_top.sv
