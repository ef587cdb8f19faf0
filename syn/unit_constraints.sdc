# Timing constraints of one unit alone (make synth), the same file for every unit. The unit's
# core clock port is clk (400 MHz); a unit with a MAC side also has mac_clk (312.5 MHz), with
# its MAC client streams and mac_rst on that clock. As in syn/constraints.sdc: core_clk first,
# its period written as a number (the flow takes the synthesis delay target from that line);
# the paths between the clocks (the common cells' Gray-pointer FIFOs and reset synchronizers)
# get the bounds of syn/constraints.sdc, with its reasons; 30% of each port's clock period is
# taken outside the unit on every input and output.

create_clock -name core_clk -period 2500 [get_ports clk]
set mac_clk_port [get_ports -quiet mac_clk]
if { [llength $mac_clk_port] > 0 } {
    create_clock -name mac_clk -period 3200 $mac_clk_port
    # Crossings as in syn/constraints.sdc: one destination period on every path between the
    # clocks, the shorter period into the Gray-pointer synchronizers, no hold check
    set core_period [get_property [get_clocks core_clk] period]
    set mac_period [get_property [get_clocks mac_clk] period]
    set gray_sync_regs [get_cells -quiet -hierarchical *gray_sync*sync_reg*]
    set_max_delay $mac_period -ignore_clock_latency -from [get_clocks core_clk] \
        -to [get_clocks mac_clk]
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks mac_clk] \
        -to [get_clocks core_clk]
    if { [llength $gray_sync_regs] > 0 } {
        set_max_delay [expr {min($core_period, $mac_period)}] -ignore_clock_latency \
            -from [get_clocks core_clk] -to $gray_sync_regs
        set_max_delay [expr {min($core_period, $mac_period)}] -ignore_clock_latency \
            -from [get_clocks mac_clk] -to $gray_sync_regs
    }
    set_false_path -hold -from [get_clocks core_clk] -to [get_clocks mac_clk]
    set_false_path -hold -from [get_clocks mac_clk] -to [get_clocks core_clk]
}

set io_budget 0.30
set mac_ports [get_ports -quiet {mac_rst s_axis_rx_* m_axis_tx_*}]
set clock_ports [get_ports -quiet {clk mac_clk}]
foreach port [all_inputs] {
    if { [lsearch -exact $clock_ports $port] >= 0 } {
        continue
    }
    if { [lsearch -exact $mac_ports $port] >= 0 } {
        set_input_delay [expr {3200 * $io_budget}] -clock [get_clocks mac_clk] $port
    } else {
        set_input_delay [expr {2500 * $io_budget}] -clock [get_clocks core_clk] $port
    }
}
foreach port [all_outputs] {
    if { [lsearch -exact $mac_ports $port] >= 0 } {
        set_output_delay [expr {3200 * $io_budget}] -clock [get_clocks mac_clk] $port
    } else {
        set_output_delay [expr {2500 * $io_budget}] -clock [get_clocks core_clk] $port
    }
}
