# Timing constraints for one unit laid out alone, one clock at 425 MHz (ASAP7 units are picoseconds).
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# A unit port faces another unit in the same clock. The maximum input and output delays are 30% of the
# period each, so a path from a unit's register to its output, or from its input to a register, has 70% of
# the cycle, and a shallow path straight from an input to an output (valid to ready, for example) still has
# 40%. The paths between units are timed whole in the flat run of make synth, which decides them.
# The minimum input delay is 10% of the period, because the neighbour's registers sit behind a clock tree like this
# unit's, so its data leaves at least that plus a clock-to-output after the ideal edge. With only a clock-to-output,
# every port-to-register path needs the hold buffers of a whole tree. Note that the figure is fixed while the tree is
# not: a unit of 30,000 cells has about 210 ps of insertion delay at BC and 330 to 360 ps at WC, so each of its
# inputs that reaches a register without logic still needs about 140 ps of hold buffers at WC.
# The minimum output delay is the receiver's hold time.
set port_max_delay [expr {0.30 * $clk_period}]
set port_min_input_delay [expr {0.10 * $clk_period}]
set port_min_output_delay 20
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $port_min_input_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_output_delay -clock clk [all_outputs]

# rst_n comes from the block port and is timed like the data inputs, because the synchronous reset
# reaches every flop through logic on its D pin and every flop must see the release in the same cycle.

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
