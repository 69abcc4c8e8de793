# ============================================================================
# mbp_evt.sby  Trigger unit job start and guard proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top mbp_evt_formal_top mbp_pkg.sv mbp_evt_pkg.sv mbp_regbus_if.sv mbp_evt_if.sv mbp_job_if.sv mbp_irq_if.sv mbp_evt_irq.sv mbp_evt_trig.sv mbp_evt.sv mbp_evt_props.sv mbp_evt_props_bind.sv mbp_evt_formal_top.sv
prep -top mbp_evt_formal_top

[files]
../../rtl/pkg/mbp_pkg.sv
../../rtl/evt/mbp_evt_pkg.sv
../../rtl/if/mbp_regbus_if.sv
../../rtl/if/mbp_evt_if.sv
../../rtl/if/mbp_job_if.sv
../../rtl/if/mbp_irq_if.sv
../../rtl/evt/mbp_evt_irq.sv
../../rtl/evt/mbp_evt_trig.sv
../../rtl/evt/mbp_evt.sv
mbp_evt_props.sv
mbp_evt_props_bind.sv
mbp_evt_formal_top.sv
