# Port figures of one synthesized unit for scripts/unit_links.py. Every port gets zero external delay, so each
# figure is the slack left for the other side of the link.
foreach lib $::env(LIBS) { read_liberty $lib }
read_verilog $::env(NETLIST)
link_design $::env(UNIT)

# CONSTRAINTS
create_clock -name clk -period $::env(PERIOD) [get_ports clk]
set_clock_uncertainty $::env(UNCERTAINTY) [get_clocks clk]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk [all_outputs]
set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

proc bus {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] {} name
  return $name
}

# RAM macros count as registers
set reg_d [all_registers -data_pins]
set reg_ck [all_registers -clock_pins]
set macros [get_cells -quiet -filter "ref_name=~fake*" *]
if {[llength $macros]} {
  set macro_inputs [get_pins -of_objects $macros -filter "direction==input"]
  set reg_d [concat $reg_d $macro_inputs]
  set reg_ck [concat $reg_ck $macro_inputs]
}

set out [open $::env(OUT) w]
set in_buses {}
foreach port $inputs { dict lappend in_buses [bus $port] $port }
set out_buses {}
foreach port [all_outputs] { dict lappend out_buses [bus $port] $port }

# INPUT TO REGISTER AND INPUT TO OUTPUT
foreach {name bits} $in_buses {
  set width [llength $bits]
  set path [lindex [find_timing_paths -from $bits -to $reg_d -path_delay max -group_path_count 1] 0]
  if {$path ne ""} {
    puts $out [format "in2reg %s %d %.1f %s" $name $width [get_property $path slack] \
      [get_full_name [get_property $path endpoint]]]
  } else {
    puts $out "in2reg $name $width none -"
  }
  set worst {}
  foreach path [find_timing_paths -from $bits -to [all_outputs] -path_delay max -group_path_count 100000 \
      -endpoint_path_count 1] {
    set output [bus [get_property $path endpoint]]
    set slack [get_property $path slack]
    if {![dict exists $worst $output] || $slack < [dict get $worst $output]} { dict set worst $output $slack }
  }
  foreach {output slack} $worst { puts $out [format "in2out %s %d %.1f %s" $name $width $slack $output] }
}

# REGISTER TO OUTPUT
foreach {name bits} $out_buses {
  set width [llength $bits]
  set path [lindex [find_timing_paths -from $reg_ck -to $bits -path_delay max -group_path_count 1] 0]
  if {$path ne ""} {
    puts $out [format "reg2out %s %d %.1f %s" $name $width [get_property $path slack] \
      [get_full_name [get_property $path startpoint]]]
  } else {
    puts $out "reg2out $name $width none -"
  }
}
close $out
exit
