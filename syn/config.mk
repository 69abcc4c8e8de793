# ============================================================================
# config.mk  Layout settings shared by every unit
# ============================================================================

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME    ?= mbp_ctl
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(SYN_DIR)mbp_top.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

MACRO_CELLS = fakeram7_256x32 fakeram7_2048x39 fakeram_512x8

export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_CELLS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no layout, so their GDS cells stay empty
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.60

# Pins take every track. The crossbar alone has some 5,600 pins, which do
# not fit the default of every second track at this utilization.
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# Slew and capacitance are repaired with margin, because the estimates of
# global route fall short of the routed wires of the whole block. Its first
# layout left 203 pins over the slew limit after detailed route, the worst
# at 513 ps against 320 ps.
export SLEW_MARGIN       = 30
export CAP_MARGIN        = 20

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------

export POST_FLOORPLAN_TCL = $(SYN_DIR)floorplan_post.tcl
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)global_route_post.tcl
