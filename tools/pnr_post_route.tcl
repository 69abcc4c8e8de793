# ============================================================================
# pnr_post_route.tcl  Repair on extracted parasitics after detailed route
# ============================================================================

# The repairs of global route time estimates, and the final report times the
# extracted wires. Limits, setup and hold are therefore repaired once more on
# an exact extraction with the final report's rules. Rounds that leave the
# design worse are undone.
repair_routed_timing \
    -setup_margin 5 \
    -extract_args [list -ext_model_file $::env(RCX_RULES) -exact] \
    -design_args  [list -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN)]
