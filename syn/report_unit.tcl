# Post-synthesis figures of one unit alone (make synth), run in OpenROAD through the flow's
# loader (the flow's "run" target with RUN_SCRIPT set to this file). Writes synth_unit.rpt to
# the flow's reports folder: one line "through ..." for the combinational input-to-output paths
# (below), one line "clock <name> <worst setup slack ps> <failing endpoints>" per clock at the
# slow corner (WC) for the other paths, the reset inputs left out as in syn/report_paths.tcl
# (they are unbuffered before placement), and the worst path in full. Cells, flip-flops, macros
# and area are read from the flow's synth_stat.txt by syn/synth_units.sh. A unit with both clocks
# also gets the crossing check of syn/check_crossings.tcl (synth_unit_crossings.rpt and a line
# "crossings <failures>"); the script fails after writing its reports when that check fails.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

source [file join [file dirname [info script]] check_crossings.tcl]

set corner WC
# The crossing check runs first, before the reset inputs are lifted below
set crossing_failures 0
set crossings_checked [expr { [llength [get_clocks -quiet mac_clk]] > 0 }]
if { $crossings_checked } {
    set crossing_failures [omr_check_crossings $corner \
        $::env(REPORTS_DIR)/synth_unit_crossings.rpt]
}

set out [open $::env(REPORTS_DIR)/synth_unit.rpt w]
set resets [get_ports -quiet {rst mac_rst}]
if { [llength $resets] > 0 } {
    set_false_path -from $resets
}

# Combinational paths from an input to an output of the unit: written on one line, "through
# <worst setup slack ps> <failing endpoints> <worst path>" ("through none 0" when there is none),
# then left out of the clock lines below by a false path in this report only. Under the unit
# budgets of syn/unit_constraints.sdc such a path has no time of its own, so its slack is minus
# its delay.
set data_inputs {}
foreach port [all_inputs] {
    if { [lsearch -exact [get_ports -quiet {clk mac_clk rst mac_rst}] $port] < 0 } {
        lappend data_inputs $port
    }
}
set through {}
if { [llength $data_inputs] > 0 && [llength [all_outputs]] > 0 } {
    set through [find_timing_paths -path_delay max -corner $corner -from $data_inputs \
        -to [all_outputs] -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
}
if { [llength $through] == 0 } {
    puts $out "through none 0"
} else {
    set through_fail 0
    foreach path_end $through {
        if { [get_property $path_end slack] < 0 } {
            incr through_fail
        }
    }
    set first [lindex $through 0]
    puts $out [format "through %.1f %d %s -> %s" [get_property $first slack] $through_fail \
        [get_full_name [get_property $first startpoint]] \
        [get_full_name [get_property $first endpoint]]]
    set_false_path -from $data_inputs -to [all_outputs]
}

# Worst setup slack and failing endpoints per clock, paths with a register at one end at least
foreach clk [all_clocks] {
    set ends [find_timing_paths -path_delay max -corner $corner -to $clk \
        -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
    # One path per path group (the clock's and the crossing bounds'), worst first
    set worst [find_timing_paths -path_delay max -corner $corner -to $clk \
        -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $worst] == 0 } {
        puts $out [format "clock %s none 0" [get_name $clk]]
        continue
    }
    puts $out [format "clock %s %.1f %d" [get_name $clk] \
        [get_property [lindex $worst 0] slack] [llength $ends]]
}
if { $crossings_checked } {
    puts $out "crossings $crossing_failures"
}
close $out
report_checks -path_delay max -corner $corner -group_path_count 1 -format full_clock_expanded \
    >> $::env(REPORTS_DIR)/synth_unit.rpt
if { $crossing_failures > 0 } {
    error "crossing check: $crossing_failures failures (synth_unit_crossings.rpt)"
}
