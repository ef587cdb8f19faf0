# Post-synthesis figures of one unit alone (make synth), run in OpenROAD through the flow's
# loader (the flow's "run" target with RUN_SCRIPT set to this file). Writes synth_unit.rpt to
# the flow's reports folder: one line "clock <name> <worst setup slack ps> <failing endpoints>"
# per clock at the slow corner (WC), the reset inputs left out as in syn/report_paths.tcl (they
# are unbuffered before placement), and the worst path in full. Cells, flip-flops, macros and
# area are read from the flow's synth_stat.txt by syn/synth_units.sh. A unit with both clocks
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
foreach clk [all_clocks] {
    set ends [find_timing_paths -path_delay max -corner $corner -to $clk \
        -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
    set worst [find_timing_paths -path_delay max -corner $corner -to $clk \
        -group_path_count 1 -endpoint_path_count 1]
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
