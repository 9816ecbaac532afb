# CLOCK
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]
# Setup carries the period jitter of the clock source. Hold compares the launch
# and capture of one edge, where that jitter cancels, so its figure covers only
# skew that the extracted clock tree does not show. A 50 ps hold figure is more
# than the clock-to-output delay of an ASAP7 flop at the fast corner, and would
# put hold buffers between every pair of back-to-back flops.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The neighbours launch and capture on flops clocked by clk. The minimum input
# delay is the fastest launch a neighbour can make, a flop driving the port
# directly: 30 ps is the smallest CLK to QN delay of DFFHQNx1_ASAP7_75t_R in
# the fast-corner Liberty (32.2 ps at its smallest slew and load, 29.7 ps with
# an ideal clock edge). The minimum output delay of 0 is the neighbour's flop
# capturing on the same edge with no hold time of its own, so neither side
# credits a boundary path with logic that may not be there.
#
# Inside mfh_top every unit hangs on one clock tree, balanced by clock tree
# synthesis, so a neighbour's flop is clocked when ours are, within the tree's
# skew. A unit laid out alone is the root of a tree of its own, whose flops are
# clocked several hundred ps after its clk_i port. Port delays taken from the
# ideal edge at clk_i would then let an input change that long before our flops
# see the edge (hold repair on every input path, -400 ps left on the UL buffer)
# and give an output that much less of the period. The port delays are
# therefore referred to the clock as it reaches one of the unit's own flops
# (-reference_pin). With ideal clocks, before clock tree synthesis, that is the
# edge at clk_i as before. Skew between that flop and the others of the unit is
# timed as it is, and clock uncertainty stays on every path.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set port_ref [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -clock clk -max [expr {0.3 * $clk_period}] -reference_pin $port_ref $inputs
set_input_delay -clock clk -min 30 -reference_pin $port_ref $inputs
set_output_delay -clock clk -max [expr {0.3 * $clk_period}] -reference_pin $port_ref [all_outputs]
set_output_delay -clock clk -min 0 -reference_pin $port_ref [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# RESET
# Before placement the synchronized reset is one unbuffered net to every flop,
# so paths launched by the reset synchronizer (or by rst_ni where a unit is
# built alone) only report that net's fanout. They are left out here and
# restored by reset_timing.tcl before clock tree synthesis, once placement has
# buffered the net.
set reset_sources [concat [get_cells -quiet u_rst_sync*] [get_ports rst_ni]]
set_false_path -from $reset_sources
