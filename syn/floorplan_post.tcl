# ============================================================================
# floorplan_post.tcl  Reset timing from placement on
# ============================================================================

# mbp_top.sdc leaves rst_ni untimed while its net has no buffer tree.
# Placement builds that tree, so the cut is taken back here, before the
# floorplan constraints are written for the later steps.
unset_path_exceptions -from [get_ports rst_ni]
