# Post-synthesis report of the synthesized netlist: setup timing at the slow (WC) corner, cell
# count and area per unit. Run in OpenROAD through the flow's own loader (the flow's "run" target
# with RUN_SCRIPT set to this file). Writes to the flow's reports folder:
#   synth_worst_paths.rpt    the 10 worst setup paths to distinct endpoints, in full;
#   synth_worst_summary.rpt  the same 10 paths, one line each: slack, clock, logic levels,
#                            startpoint and endpoint;
#   synth_worst_units.rpt    per unit (the endpoint's top-level instance; "port" for an output
#                            port): worst setup slack, failing endpoints, total negative slack and
#                            the worst path;
#   synth_clocks.rpt         worst setup slack per clock and the reset inputs' paths;
#   synth_area_units.rpt     standard cells, macros and area per unit, as far as cell names
#                            carry the unit;
#   synth_crossings.rpt      every path between core_clk and mac_clk by kind, checked against
#                            its crossing bound (syn/check_crossings.tcl; the script fails when
#                            that check fails).
# No wire parasitics exist before placement and synthesis leaves high-fanout nets unbuffered, so
# the slacks are estimates (Synthesis and timing, "Constraints").

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] check_crossings.tcl]
load_design 1_2_yosys.v 1_synth.sdc

set corner WC
set rpt_dir $::env(REPORTS_DIR)
set reset_ports [get_ports {core_rst mac_rst}]

# Clock-domain crossings (syn/check_crossings.tcl), on the constraints as loaded, before the
# reset inputs are lifted below; the script fails after writing every report when it fails
set crossing_failures [omr_check_crossings $corner $rpt_dir/synth_crossings.rpt]

# The unit of an instance or pin name: the first level of its hierarchical name
proc unit_of { name } {
    if { [string first "/" $name] < 0 } {
        return port
    }
    return [lindex [split $name "./"] 0]
}

# Logic levels of a path: the cells it passes through between its launching register or macro
# (or input port) and its endpoint, counted as the cell output pins on the data path other than
# the launching cell's
proc logic_levels { path_end } {
    set outputs 0
    foreach pin [[$path_end path] pins] {
        if { ![$pin is_top_level_port] && [get_property $pin direction] == "output" } {
            incr outputs
        }
    }
    if { ![[get_property $path_end startpoint] is_top_level_port] } {
        incr outputs -1
    }
    return $outputs
}

proc clock_of { path_end } {
    set clk [get_property $path_end endpoint_clock]
    if { $clk == "" || $clk == "NULL" } {
        return "-"
    }
    return [get_name $clk]
}

# ---------------------------------------------------------------------------------------------
# The reset inputs: core_rst and mac_rst each reach every reset register of their domain through
# a net that the flow buffers only at placement. Their paths are written on their own and then
# left out of the data-path figures below, by a false path in this report only (the SDC times
# them in every stage of the flow).
# ---------------------------------------------------------------------------------------------
set out [open $rpt_dir/synth_clocks.rpt w]
puts $out "Reset inputs (unbuffered before placement), worst setup path each:"
foreach port {core_rst mac_rst} {
    set ends [find_timing_paths -path_delay max -corner $corner -from [get_ports $port] \
        -group_path_count 1 -endpoint_path_count 1]
    foreach path_end $ends {
        puts $out [format "  %-8s slack %9.1f ps  fanout %6d  to %s" $port \
            [get_property $path_end slack] \
            [llength [get_pins -of_objects [get_nets $port]]] \
            [get_full_name [get_property $path_end endpoint]]]
    }
}
set_false_path -from $reset_ports

# ---------------------------------------------------------------------------------------------
# Worst paths
# ---------------------------------------------------------------------------------------------
report_checks -path_delay max -corner $corner -group_path_count 10 -endpoint_path_count 1 \
    -sort_by_slack -fields {fanout cap slew input_pin} -digits 1 \
    > $rpt_dir/synth_worst_paths.rpt

set path_ends [find_timing_paths -path_delay max -corner $corner -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack]

set summary [open $rpt_dir/synth_worst_summary.rpt w]
puts $summary [format "%4s %9s %-9s %6s  %s" rank "slack ps" clock levels "startpoint -> endpoint"]
set rank 0
foreach path_end [lrange $path_ends 0 9] {
    incr rank
    puts $summary [format "%4d %9.1f %-9s %6d  %s -> %s" $rank \
        [get_property $path_end slack] [clock_of $path_end] \
        [logic_levels $path_end] [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
}
close $summary

# Worst slack per clock and per unit
set clock_ws [dict create]
set clock_fail [dict create]
set unit_ws [dict create]
set unit_fail [dict create]
set unit_tns [dict create]
set unit_path [dict create]
foreach path_end $path_ends {
    set end_name [get_full_name [get_property $path_end endpoint]]
    set slack [get_property $path_end slack]
    set unit [unit_of $end_name]
    set clk [clock_of $path_end]
    if { ![dict exists $clock_ws $clk] } {
        dict set clock_ws $clk $slack
        dict set clock_fail $clk 0
    }
    if { ![dict exists $unit_ws $unit] } {
        dict set unit_ws $unit $slack
        dict set unit_fail $unit 0
        dict set unit_tns $unit 0.0
        dict set unit_path $unit [format "%s -> %s (%d levels)" \
            [get_full_name [get_property $path_end startpoint]] $end_name \
            [logic_levels $path_end]]
    }
    if { $slack < 0 } {
        dict incr clock_fail $clk
        dict incr unit_fail $unit
        dict set unit_tns $unit [expr { [dict get $unit_tns $unit] + $slack }]
    }
}

puts $out ""
puts $out "Data paths (reset inputs left out), worst setup slack per endpoint clock at $corner:"
puts $out [format "  %-9s %10s %9s" clock "ws (ps)" failing]
foreach clk [dict keys $clock_ws] {
    puts $out [format "  %-9s %10.1f %9d" $clk [dict get $clock_ws $clk] \
        [dict get $clock_fail $clk]]
}
close $out

set out [open $rpt_dir/synth_worst_units.rpt w]
puts $out [format "%-20s %10s %8s %12s  %s" unit "ws (ps)" failing "tns (ps)" "worst path"]
foreach unit [dict keys $unit_ws] {
    puts $out [format "%-20s %10.1f %8d %12.1f  %s" $unit \
        [dict get $unit_ws $unit] [dict get $unit_fail $unit] \
        [dict get $unit_tns $unit] [dict get $unit_path $unit]]
}
close $out

# ---------------------------------------------------------------------------------------------
# Cells and area per unit
# ---------------------------------------------------------------------------------------------
set unit_cells [dict create]
set unit_macros [dict create]
set unit_area [dict create]
foreach inst [get_cells -hierarchical *] {
    set lib_cell [get_lib_cells -quiet -of_objects $inst]
    if { $lib_cell == "" } {
        continue
    }
    # Registers and macros keep their hierarchical names, and so do all cells of a module the
    # flow keeps as a hierarchy level; the mapper names the combinational cells it creates in a
    # flattened level without one ("unattributed")
    set inst_name [get_full_name $inst]
    if { [string first "." $inst_name] < 0 && [string first "/" $inst_name] < 0 } {
        set unit unattributed
    } else {
        set unit [lindex [split $inst_name "./"] 0]
    }
    set area [get_property $lib_cell area]
    if { ![dict exists $unit_cells $unit] } {
        dict set unit_cells $unit 0
        dict set unit_macros $unit 0
        dict set unit_area $unit 0.0
    }
    if { [string match "fake*" [get_name $lib_cell]] } {
        dict incr unit_macros $unit
    } else {
        dict incr unit_cells $unit
    }
    dict set unit_area $unit [expr { [dict get $unit_area $unit] + $area }]
}
set out [open $rpt_dir/synth_area_units.rpt w]
puts $out [format "%-20s %10s %7s %14s" unit "std cells" macros "area (um^2)"]
set total_cells 0
set total_macros 0
set total_area 0.0
foreach unit [lsort [dict keys $unit_cells]] {
    puts $out [format "%-20s %10d %7d %14.1f" $unit [dict get $unit_cells $unit] \
        [dict get $unit_macros $unit] [dict get $unit_area $unit]]
    incr total_cells [dict get $unit_cells $unit]
    incr total_macros [dict get $unit_macros $unit]
    set total_area [expr { $total_area + [dict get $unit_area $unit] }]
}
puts $out [format "%-20s %10d %7d %14.1f" total $total_cells $total_macros $total_area]
close $out

report_tns -digits 1
report_wns -digits 1

puts "crossings: $crossing_failures failures (synth_crossings.rpt)"
if { $crossing_failures > 0 } {
    error "crossing check: $crossing_failures failures (synth_crossings.rpt)"
}
