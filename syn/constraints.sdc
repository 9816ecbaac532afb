# CLOCK
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# The neighbours launch and capture on flops clocked by clk. The minimum input
# delay is their clock latency plus clock-to-output delay, and the receiving
# flop's hold time is covered by our own clock-to-output delay.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max [expr {0.3 * $clk_period}] $inputs
set_input_delay -clock clk -min [expr {0.1 * $clk_period}] $inputs
set_output_delay -clock clk -max [expr {0.3 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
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
