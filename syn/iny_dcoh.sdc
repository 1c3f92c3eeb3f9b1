# Timing constraints for iny_dcoh, one clock at 425 MHz (ASAP7 units are picoseconds).
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Every port faces a registered block in the same clock (AXI engines, link layer, APB bridge, and the
# reset synchronizer for rst_n). The maximum delays leave 60% of the cycle to the block for the other
# side's clock-to-output and wiring. The minimum delay is the other side's fastest clock-to-output, for hold.
# rst_n is timed like the data inputs, because the synchronous reset reaches every flop through logic on
# its D pin and every flop must see the release in the same cycle.
set port_max_delay [expr {0.40 * $clk_period}]
set port_min_delay 20
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_max_delay -clock clk $inputs
set_input_delay -min $port_min_delay -clock clk $inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
