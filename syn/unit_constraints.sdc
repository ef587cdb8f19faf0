# Timing constraints of one unit alone (make synth), the same file for every unit. The unit's
# core clock port is clk (400 MHz); a unit with a MAC side also has mac_clk (312.5 MHz), with
# its MAC client streams and mac_rst on that clock. As in syn/constraints.sdc: core_clk first,
# its period written as a number (the flow takes the synthesis delay target from that line);
# the paths between the clocks (the common cells' Gray-pointer FIFOs and reset synchronizers)
# get the bounds of syn/constraints.sdc, with its reasons. Port budgets below.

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

# ---------------------------------------------------------------------------------------------
# Port budgets. A path between two units runs from a register of one unit through its output
# and the next unit's input to a register of that unit, in one period: each unit gets half, so
# every port between units has a maximum external delay of 50% of its clock period, and the two
# halves add up to one period. A combinational path from a unit's input to one of its outputs
# is left no time (its input's and its output's external delays already take the period), so it
# shows as negative slack as large as its own delay; only a timing run of the assembled design
# can give such a chain its share. Ports of the block itself keep their names in the units
# (m_axi_*, s_axil_*, m_axis_tx_*, s_axis_rx_*, irq and the resets rst and mac_rst, which are
# core_rst and mac_rst at omr_top) and get the block's budget of syn/constraints.sdc: 30%
# outside. Minimum external delays: 0 on every input (an input may change at the clock edge);
# 0 on outputs between units (the next unit's input check covers its registers' hold), -50 ps
# on the block's outputs (as in syn/constraints.sdc). Every input but the clocks is driven by
# an ASAP7 BUFx2 cell and every output drives 3 fF.
# ---------------------------------------------------------------------------------------------
set unit_budget 0.50
set block_budget 0.30
set input_min_delay 0
set unit_output_min_delay 0
set block_output_min_delay -50
set output_load 3
set input_drive_cell BUFx2_ASAP7_75t_R

set mac_ports [get_ports -quiet {mac_rst s_axis_rx_* m_axis_tx_*}]
set block_ports [get_ports -quiet {rst mac_rst m_axi_* s_axil_* m_axis_tx_* s_axis_rx_* irq*}]
set clock_ports [get_ports -quiet {clk mac_clk}]

# The clock, period, budget and minimum output delay of one port
proc omr_port_timing { port } {
    global mac_ports block_ports unit_budget block_budget unit_output_min_delay
    global block_output_min_delay
    set clk core_clk
    if { [lsearch -exact $mac_ports $port] >= 0 } {
        set clk mac_clk
    }
    set period [get_property [get_clocks $clk] period]
    if { [lsearch -exact $block_ports $port] >= 0 } {
        return [list $clk [expr {$period * $block_budget}] $block_output_min_delay]
    }
    return [list $clk [expr {$period * $unit_budget}] $unit_output_min_delay]
}

foreach port [all_inputs] {
    if { [lsearch -exact $clock_ports $port] >= 0 } {
        continue
    }
    lassign [omr_port_timing $port] clk delay min_out
    set_input_delay -max $delay -clock [get_clocks $clk] $port
    set_input_delay -min $input_min_delay -clock [get_clocks $clk] $port
    set_driving_cell -lib_cell $input_drive_cell -pin Y $port
}
foreach port [all_outputs] {
    lassign [omr_port_timing $port] clk delay min_out
    set_output_delay -max $delay -clock [get_clocks $clk] $port
    set_output_delay -min $min_out -clock [get_clocks $clk] $port
    set_load $output_load $port
}
