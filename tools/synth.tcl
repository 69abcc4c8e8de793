# ============================================================================
# synth.tcl  Slow-corner synthesis and timing reports
# ============================================================================

# ----------------------------------------------------------------------------
# Settings from make
# ----------------------------------------------------------------------------

foreach name {SYNTH_TOP SYNTH_FILE_LIST SYNTH_SDC SYNTH_LIBS SYNTH_LEFS SYNTH_OUT} {
    if {![info exists env($name)] || $env($name) eq ""} {
        error "synth.tcl: $name is not set"
    }
}

set top       $env(SYNTH_TOP)
set out_dir   $env(SYNTH_OUT)
set params    [expr {[info exists env(SYNTH_PARAMS)]   ? $env(SYNTH_PARAMS)   : ""}]
set dont_use  [expr {[info exists env(SYNTH_DONT_USE)] ? $env(SYNTH_DONT_USE) : ""}]
set threads   [expr {[info exists env(SYNTH_THREADS)]  ? $env(SYNTH_THREADS)  : 2}]
set path_rows [expr {[info exists env(SYNTH_PATHS)]    ? $env(SYNTH_PATHS)    : 10}]
set keep      [expr {[info exists env(SYNTH_KEEP)]     ? $env(SYNTH_KEEP)     : ""}]
set stages    [expr {[info exists env(SYNTH_STAGES)]   ? $env(SYNTH_STAGES)   : ""}]

set_thread_count $threads

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

# The first Liberty file sets the time unit. The cell libraries use ps and
# the macro libraries ns, so make passes the macros last.
foreach lib $env(SYNTH_LIBS) {
    read_liberty $lib
}
foreach lef $env(SYNTH_LEFS) {
    read_lef $lef
}

if {$dont_use ne ""} {
    set_dont_use $dont_use
}
if {[info exists env(SYNTH_TIE_CELLS)] && [llength $env(SYNTH_TIE_CELLS)] == 4} {
    lassign $env(SYNTH_TIE_CELLS) high_cell high_pin low_cell low_pin
    set_tie_cells -high [list $high_cell $high_pin] -low [list $low_cell $low_pin]
}

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

proc read_file_list {path} {
    set channel [open $path r]
    set files [list]
    foreach line [split [read $channel] "\n"] {
        set line [string trim $line]
        if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
            continue
        }
        lappend files $line
    }
    close $channel
    return $files
}

set sources [read_file_list $env(SYNTH_FILE_LIST)]

set rtl_options [list -top $top]
foreach assignment $params {
    lappend rtl_options -parameter $assignment
}
read_rtl {*}$rtl_options $sources

# Units stay modules of their own so that cells and area can be counted per unit
if {$keep ne ""} {
    set_keep_hierarchy {*}$keep
}

# Registers keep their polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity

read_sdc $env(SYNTH_SDC)

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

# The stage files guide the equivalence checker from the RTL to the netlist
if {$stages ne ""} {
    synthesize -stages $stages
} else {
    synthesize
}

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------

report_results                          > $out_dir/results.rpt
report_design_area                      > $out_dir/area.rpt
report_cell_usage                       > $out_dir/cells.rpt
report_memories                         > $out_dir/memories.rpt
report_estimate -path_count 4           > $out_dir/estimate.rpt
report_checks -group_count 1000000 -format end > $out_dir/endpoints.rpt

# Worst paths, one for each register group so that one wide bus does not
# fill the list
set groups [dict create]
set channel [open $out_dir/endpoints.rpt r]
while {[gets $channel line] >= 0 && [dict size $groups] < $path_rows} {
    if {![regexp {^Endpoint (\S+), slack } $line -> endpoint]} {
        continue
    }
    regsub -all {\[[0-9]+\]} $endpoint "" group
    regsub {\$.*$} $group "" group
    if {![dict exists $groups $group]} {
        dict set groups $group $endpoint
    }
}
close $channel

set channel [open $out_dir/paths.rpt w]
close $channel
dict for {group endpoint} $groups {
    report_checks -to $endpoint >> $out_dir/paths.rpt
}

write_netlist $out_dir/$top.v
