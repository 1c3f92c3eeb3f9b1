# Timing constraints for one unit laid out alone, one clock at 425 MHz (ASAP7 units are picoseconds).
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Every link between two units has one time point within the cycle, 50% unless syn/unit_links.txt gives
# another. The sender's maximum output delay is the period less the time point and the receiver's maximum
# input delay is the time point, so a path across any chain of units, through a unit from input to output
# included, adds up to one cycle. scripts/unit_links.py writes the table from the unit synthesis of make
# pnr and checks it with --check. A link that a unit passes on combinationally takes an earlier point on its
# way in and a later one on its way out, as the table gives.
# Block ports (the "block" rows of the table, and rst_n) take the 40% of syn/iny_dcoh.sdc on either side.
# rst_n is timed like the data inputs, because the synchronous reset reaches every flop through logic on
# its D pin and every flop must see the release in the same cycle.
set default_point 0.50
set block_delay [expr {0.40 * $clk_period}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$default_point * $clk_period}] -clock clk $inputs
set_output_delay -max [expr {(1.0 - $default_point) * $clk_period}] -clock clk [all_outputs]
set_input_delay -max $block_delay -clock clk [get_ports rst_n]

# HOLD
# Every input may change 280 ps after the ideal edge and every output must not change before then, so the
# sender's own run checks what the receiver assumes. The figure lies between the launch of a 30,000-cell
# unit at BC (about 210 ps of clock insertion delay plus clock-to-output) and its capture at WC (330 to 360
# ps plus uncertainty and hold time), so each side of a register-to-register link carries about half of the
# hold margin that laying the units out apart costs.
# Block ports face registers outside the block and take the minimum delays of syn/iny_dcoh.sdc instead.
set port_min_delay 280
set block_min_delay 20
set_input_delay -min $port_min_delay -clock clk $inputs
set_output_delay -min [expr {-$port_min_delay}] -clock clk [all_outputs]
set_input_delay -min $block_min_delay -clock clk [get_ports rst_n]

# A table row that matches no port of this unit stops the run, so a renamed port is noticed.
set links [open $::env(INY_UNIT_LINKS) r]
while {[gets $links line] >= 0} {
  if {[regexp {^\s*(#|$)} $line]} {
    continue
  }
  lassign $line unit pattern point
  if {$unit ne $::env(DESIGN_NAME)} {
    continue
  }
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] == 0} {
    error "unit_links: $unit has no port $pattern"
  }
  foreach port $ports {
    set in [expr {[get_property $port direction] eq "input"}]
    if {$point eq "block"} {
      set delay $block_delay
    } elseif {$in} {
      set delay [expr {$point / 100.0 * $clk_period}]
    } else {
      set delay [expr {(1.0 - $point / 100.0) * $clk_period}]
    }
    if {$in} {
      set_input_delay -max $delay -clock clk $port
    } else {
      set_output_delay -max $delay -clock clk $port
    }
    if {$point eq "block"} {
      if {$in} {
        set_input_delay -min $block_min_delay -clock clk $port
      } else {
        set_output_delay -min $block_min_delay -clock clk $port
      }
    }
  }
}
close $links

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
