# ============================================================================
# pnr_pre_cts.tcl  Port clock latency from the built clock tree
# ============================================================================

# The port delays count from registers on a tree like the block's own. The
# stock flow scripts do not read PNR_ALIGN_VIRTUAL_CLOCKS, so the virtual
# clock is set here to follow the tree from clock tree synthesis on,
# including the hold repair of that step. Only clk_port follows the tree,
# because clk_feed times the paths from port to port, which meet no register
# of the block.
align_virtual_clocks -follow clk_port
