# ============================================================================
# mbp_top.sdc  Clock and port constraints of mbp_top
# ============================================================================

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# 368.64 MHz, rounded down to the next 0.01 ps
set clock_period 2712.67

create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays count from the integrator's registers, which are taken to sit
# on a clock tree like the block's own. They are given on a virtual clock of
# the same period, which the layout flow aligns with the built tree, so that
# the tree's insertion delay does not appear as a hold miss on every input.
create_clock -name clk_port -period $clock_period

# ----------------------------------------------------------------------------
# Port budget
# ----------------------------------------------------------------------------

# The integrator keeps 40% of the period on each side of the block for its
# own clock-to-output, logic, wire and setup, which leaves 60% (1628 ps) to
# the block. The minimum delays assume a flop next to the port on the
# integrator's side: 50 ps of clock-to-output and wire on inputs, and a
# 20 ps hold time on outputs.
set input_delay_max   [expr {0.4 * $clock_period}]
set input_delay_min   50
set output_delay_max  [expr {0.4 * $clock_period}]
set output_delay_min  -20
set port_driver       BUFx2_ASAP7_75t_R
set port_load         4.0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_port -max $input_delay_max  $data_inputs
set_input_delay  -clock clk_port -min $input_delay_min  $data_inputs
set_output_delay -clock clk_port -max $output_delay_max [all_outputs]
set_output_delay -clock clk_port -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Paths from port to port
# ----------------------------------------------------------------------------

# A path from an input to an output starts and ends at the integrator's
# registers on one tree, so the spread of the block's own tree between its
# early and late arrival must not count on it. clk_port carries that spread
# from the layout flow on, and a hold check of such a path (rst_ni to the
# antenna tready outputs) then failed by the whole spread. These paths are
# therefore timed on a second virtual clock with the same budget and no
# latency, and clk_port times only the paths that meet a register.
create_clock -name clk_feed -period $clock_period

set_input_delay  -clock clk_feed -max $input_delay_max  -add_delay $data_inputs
set_input_delay  -clock clk_feed -min $input_delay_min  -add_delay $data_inputs
set_output_delay -clock clk_feed -max $output_delay_max -add_delay [all_outputs]
set_output_delay -clock clk_feed -min $output_delay_min -add_delay [all_outputs]

set_false_path -from [get_clocks clk_port] -to [get_clocks clk_port]
set_false_path -from [get_clocks clk_feed] -to [get_clocks {clk clk_port}]
set_false_path -from [get_clocks {clk clk_port}] -to [get_clocks clk_feed]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_ni reaches every control flop through one net that has no buffer
# tree until placement builds it, so its timing before then means nothing.
# It is cut here, and the layout flow takes the cut back after floorplan,
# from which point rst_ni is timed like every other input.
set_false_path -from [get_ports rst_ni]
