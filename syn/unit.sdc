# Timing constraints for one unit laid out alone, one clock at 425 MHz (ASAP7 units are picoseconds).
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set clk_uncertainty 50
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# REFERENCE REGISTER
# Port delays count from the clock at one register of the unit, the middle one by name, not from the ideal edge.
# Each unit laid out alone builds its own clock tree, 110 to 360 ps deep, so the ideal edge is no common
# reference for two units. The block's clock tree must bring the reference registers of all units to one
# arrival, within the clock uncertainty, and the two sides of every link then meet at that arrival.
set reference_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match "fake*" [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend reference_pins [get_full_name $pin]
  }
}
if {[llength $reference_pins] == 0} {
  error "unit.sdc: no register clock pin for the port delays"
}
set reference [get_pins [lindex [lsort $reference_pins] [expr {[llength $reference_pins] / 2}]]]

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
# A link input may change 50 ps after the reference clock, which is about the clock-to-output time of a register
# at BC with its output buffer, and a link output must hold until then, so each sender's own run checks what its
# receivers assume. Block ports and rst_n keep the minimum delays of syn/iny_dcoh.sdc: inputs change 20 ps after
# the clock, and outputs hold until 30 ps after it (its 20 ps minimum output delay with the uncertainty).
set default_point 0.50
set block_delay [expr {0.40 * $clk_period}]
set link_change 50
set block_input_change 20
set block_output_hold 30
set inputs [delete_from_list [all_inputs] [get_ports clk]]

# The last argument is the time after the reference clock from which an input may change or until which an output
# must hold. The minimum output delay is the uncertainty less that time, because the hold check of an output adds
# the uncertainty.
proc port_delay {port max change} {
  set options [list -clock clk -reference_pin $::reference]
  if {[get_property $port direction] eq "input"} {
    set_input_delay -max $max {*}$options $port
    set_input_delay -min $change {*}$options $port
  } else {
    set_output_delay -max $max {*}$options $port
    set_output_delay -min [expr {$::clk_uncertainty - $change}] {*}$options $port
  }
}

foreach port $inputs {
  port_delay $port [expr {$default_point * $clk_period}] $link_change
}
foreach port [all_outputs] {
  port_delay $port [expr {(1.0 - $default_point) * $clk_period}] $link_change
}
port_delay [get_ports rst_n] $block_delay $block_input_change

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
    set input [expr {[get_property $port direction] eq "input"}]
    if {$point eq "block"} {
      port_delay $port $block_delay [expr {$input ? $block_input_change : $block_output_hold}]
    } elseif {$input} {
      port_delay $port [expr {$point / 100.0 * $clk_period}] $link_change
    } else {
      port_delay $port [expr {(1.0 - $point / 100.0) * $clk_period}] $link_change
    }
  }
}
close $links

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
