# Clock-domain crossing check, sourced by syn/report_paths.tcl and syn/report_unit.tcl after the
# design and its SDC are loaded. omr_check_crossings writes one report and returns the number of
# failures. Every setup path between core_clk and mac_clk is classified by its ends:
#   gray       into the first stage of a Gray-pointer synchronizer (*gray_sync*sync_reg*);
#   sync       into the first stage of any other synchronizer (*sync_reg*: reset synchronizers);
#   fifo_out   from an asynchronous FIFO's entry register (*g_entry*data_reg*) to its output
#              register;
#   unexpected anything else.
# A path fails when it is of kind unexpected, when it is timed by the clock relation instead of
# the SDC's crossing bound (no set_max_delay on it, so the bound is missing), when its required
# time is above its bound (gray: the shorter of the two periods, which also bounds the skew
# between the bits of one pointer; sync and fifo_out: the destination period), or when its setup
# slack is negative. A path from a reset input port is checked the same way except for its slack,
# which is written but not failed: before placement the reset nets are unbuffered (Synthesis and
# timing, "Constraints"); the flow's own setup checks after placement time it against the same
# bound. No path at all in a direction, or no Gray-pointer path, fails too: a crossing the search
# cannot see is not a pass (asynchronous clock groups or a false path would hide them).
# Use: omr_check_crossings <corner> <report file> (returns the failure count)

proc omr_check_crossings { corner rpt_file } {
    set out [open $rpt_file w]
    set failures 0
    foreach {from_clk to_clk} {core_clk mac_clk mac_clk core_clk} {
        set from_period [get_property [get_clocks $from_clk] period]
        set to_period [get_property [get_clocks $to_clk] period]
        set gray_bound [expr { min($from_period, $to_period) }]
        set kinds [dict create gray 0 sync 0 fifo_out 0 unexpected 0]
        set worst [dict create gray "" sync "" fifo_out "" reset_input ""]
        set fails {}
        set ends [find_timing_paths -path_delay max -corner $corner -from [get_clocks $from_clk] \
            -to [get_clocks $to_clk] -group_path_count 1000000 -endpoint_path_count 1]
        foreach path_end $ends {
            set end_name [get_full_name [get_property $path_end endpoint]]
            set start_pin [get_property $path_end startpoint]
            set start_name [get_full_name $start_pin]
            set from_port [$start_pin is_top_level_port]
            if { [string match "*gray_sync*sync_reg*" $end_name] } {
                set kind gray
                set bound $gray_bound
            } elseif { [string match "*sync_reg*" $end_name] } {
                set kind sync
                set bound $to_period
            } elseif { [string match "*g_entry*data_reg*" $start_name] } {
                set kind fifo_out
                set bound $to_period
            } else {
                set kind unexpected
                set bound 0
            }
            dict incr kinds $kind
            set slack [get_property $path_end slack]
            set required [expr { [$path_end data_required_time] * 1e12 }]
            set line [format "%s slack %.1f ps, required %.1f ps, bound %.1f ps: %s -> %s" \
                $kind $slack $required $bound $start_name $end_name]
            set why {}
            if { $kind == "unexpected" } {
                lappend why "not a synchronizer or FIFO output path"
            } elseif { ![$path_end is_path_delay] } {
                lappend why "no crossing bound (timed by the clock relation)"
            } elseif { $required > $bound + 0.5 } {
                lappend why "required time above the bound"
            }
            set wkey [expr { $from_port ? "reset_input" : $kind }]
            if { $kind != "unexpected" && ([dict get $worst $wkey] == "" ||
                    $slack < [lindex [dict get $worst $wkey] 0]) } {
                dict set worst $wkey [list $slack $line]
            }
            if { $slack < 0 && !$from_port } {
                lappend why "negative slack"
            }
            if { [llength $why] > 0 } {
                lappend fails "  FAIL ([join $why {, }]): $line"
            }
        }
        puts $out [format \
            "%s -> %s: %d endpoints: gray %d, sync %d, FIFO output %d, unexpected %d" \
            $from_clk $to_clk [llength $ends] [dict get $kinds gray] [dict get $kinds sync] \
            [dict get $kinds fifo_out] [dict get $kinds unexpected]]
        foreach key {gray sync fifo_out reset_input} {
            if { [dict get $worst $key] != "" } {
                set label "worst $key"
                if { $key == "reset_input" } {
                    set label "worst from a reset input (unbuffered, slack not failed)"
                }
                puts $out "  $label: [lindex [dict get $worst $key] 1]"
            }
        }
        if { [llength $ends] == 0 || [dict get $kinds gray] == 0 } {
            lappend fails "  FAIL: no crossing path or no Gray-pointer path found"
        }
        foreach line $fails {
            puts $out $line
        }
        incr failures [llength $fails]
    }
    puts $out "crossing check: $failures failures"
    close $out
    return $failures
}
