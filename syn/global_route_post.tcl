# ============================================================================
# global_route_post.tcl  Slew repair after the last hold buffers
# ============================================================================

# Hold repair is the last buffering step of global route. Its buffers on the
# ITCM address nets, which reach every macro, can exceed the slew limit, so
# the design is repaired once more and the changed nets are routed again.
estimate_parasitics -global_routing
global_route -start_incremental
repair_design -verbose -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN)
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
