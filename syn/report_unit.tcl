# Post-synthesis figures of one unit alone (make synth), run in OpenROAD through the flow's
# loader (the flow's "run" target with RUN_SCRIPT set to this file). Writes synth_unit.rpt to
# the flow's reports folder: one line "clock <name> <worst setup slack ps> <failing endpoints>"
# per clock at the slow corner (WC), the reset inputs left out as in syn/report_paths.tcl (they
# are unbuffered before placement), and the worst path in full. Cells, flip-flops, macros and
# area are read from the flow's synth_stat.txt by syn/syn.mk.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set corner WC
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
close $out
report_checks -path_delay max -corner $corner -group_path_count 1 -format full_clock_expanded \
    >> $::env(REPORTS_DIR)/synth_unit.rpt
