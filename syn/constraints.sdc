# Omaha-RNIC (omr_top) timing constraints for the OpenROAD flow on ASAP7.
# Units: the flow reads the ASAP7 standard-cell Liberty files first, so times are in
# picoseconds (the fakeram/fakeregfile Liberty files are in ns and are converted on reading).
# The same file serves both shipped configurations and every flow stage.

current_design omr_top

# ---------------------------------------------------------------------------------------------
# Clocks. The flow takes the synthesis (ABC) delay target from the first create_clock line of
# this file, so core_clk, the faster clock, comes first and its period is written as a number
# (no other line may name the period option).
# ---------------------------------------------------------------------------------------------
create_clock -name core_clk -period 2500 [get_ports core_clk]
create_clock -name mac_clk -period 3200 [get_ports mac_clk]

# ---------------------------------------------------------------------------------------------
# Clock-domain crossings. core_clk and mac_clk have no phase relation. The only paths between
# them are those of the TX and RX frame FIFOs (omr_fifo_async) and of the reset synchronizers
# (omr_sync_reset):
# - each Gray-code pointer bit and each reset lands on the first stage of a flop synchronizer
#   (omr_sync_bit), and a pointer changes one bit at a time, so a sampled value is either the old
#   or the new one while its bits arrive within one source period of each other;
# - a FIFO entry register (written on the source clock) is read into the output register by the
#   destination clock only after the write pointer that covers it has passed the synchronizer,
#   at least two destination cycles after the write. The RX FIFO keeps its entries in two-clock
#   RAM macros, whose ports are each timed in their own clock: it has no such path.
# No clock relation times these paths, so each gets a maximum delay from the launching register
# (or input port) to the capturing register, clock latency not counted (the datapath-only
# bound; -ignore_clock_latency in OpenSTA), as the Common cells document requires (omr_fifo_async,
# "Constraints for integration"):
# - every path between the clocks: one destination clock period;
# - the paths into the first stage of a Gray-pointer synchronizer: the shorter of the two periods.
#   Each bit's delay lies between 0 and this bound, so the skew between the bits of one pointer
#   stays within one period of either clock (OpenSTA has no set_max_skew: this bound implies it).
# Hold is not checked between the clocks (false path for hold only): with no phase relation a
# hold check has no meaning; a first synchronizer stage may go metastable, and the next stage
# resolves it. syn/check_crossings.tcl fails on a crossing path without its bound or with
# negative slack.
# ---------------------------------------------------------------------------------------------
set core_period [get_property [get_clocks core_clk] period]
set mac_period [get_property [get_clocks mac_clk] period]
set gray_sync_regs [get_cells -quiet -hierarchical *gray_sync*sync_reg*]

set_max_delay $mac_period -ignore_clock_latency -from [get_clocks core_clk] \
    -to [get_clocks mac_clk]
set_max_delay $core_period -ignore_clock_latency -from [get_clocks mac_clk] \
    -to [get_clocks core_clk]
set_max_delay [expr {min($core_period, $mac_period)}] -ignore_clock_latency \
    -from [get_clocks core_clk] -to $gray_sync_regs
set_max_delay [expr {min($core_period, $mac_period)}] -ignore_clock_latency \
    -from [get_clocks mac_clk] -to $gray_sync_regs
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks mac_clk]
set_false_path -hold -from [get_clocks mac_clk] -to [get_clocks core_clk]

# ---------------------------------------------------------------------------------------------
# Port delays (the port budget of the Integration document, "Timing budget at the ports"). Each
# path through a port is one period of the port's clock, split between the SoC side and the
# block: the SoC side takes 30% (from its register to the input port, or from the output port
# to its register, setup included), the block the other 70% (from the input port to its
# register, or from its register to the output port). So the maximum external delay is 30%.
# Minimum external delays, for the hold checks at the fast corner:
# - inputs 0: an input may change as early as the clock edge (the SoC side's clock-to-output,
#   logic and wire counted as nothing), so the block's input-to-register paths alone must cover
#   its registers' hold time and clock tree latency;
# - outputs -50 ps: an output must stay unchanged for 50 ps after the clock edge (the SoC
#   register's hold time at the fast corner and the skew between the two clock trees).
# Drive and load: every input but the clocks is driven by an ASAP7 BUFx2 cell; every output
# drives 3 fF (a few ASAP7 cell inputs and a short wire on the SoC side).
# The mac_clk domain holds the MAC client streams and mac_rst; every other port is core_clk.
# ---------------------------------------------------------------------------------------------
set io_budget 0.30
set core_io_delay [expr {$core_period * $io_budget}]
set mac_io_delay [expr {$mac_period * $io_budget}]
set input_min_delay 0
set output_min_delay -50
set output_load 3
set input_drive_cell BUFx2_ASAP7_75t_R

set mac_inputs [get_ports {mac_rst s_axis_rx_* m_axis_tx_tready}]
set mac_outputs [get_ports -filter "direction == output" {m_axis_tx_*}]
set core_inputs [get_ports -filter "direction == input" {core_rst m_axi_* s_axil_*}]
set core_outputs [get_ports -filter "direction == output" {m_axi_* s_axil_* irq*}]

set_input_delay -max $core_io_delay -clock [get_clocks core_clk] $core_inputs
set_input_delay -min $input_min_delay -clock [get_clocks core_clk] $core_inputs
set_output_delay -max $core_io_delay -clock [get_clocks core_clk] $core_outputs
set_output_delay -min $output_min_delay -clock [get_clocks core_clk] $core_outputs
set_input_delay -max $mac_io_delay -clock [get_clocks mac_clk] $mac_inputs
set_input_delay -min $input_min_delay -clock [get_clocks mac_clk] $mac_inputs
set_output_delay -max $mac_io_delay -clock [get_clocks mac_clk] $mac_outputs
set_output_delay -min $output_min_delay -clock [get_clocks mac_clk] $mac_outputs

set_driving_cell -lib_cell $input_drive_cell -pin Y [concat $core_inputs $mac_inputs]
set_load $output_load [concat $core_outputs $mac_outputs]
