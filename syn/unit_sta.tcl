# Worst setup and hold slack per corner of a routed unit, with the flow's parasitics, and its unrouted nets.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics spef
} else {
  estimate_parasitics -global_routing
  set parasitics global_route
}
puts "iny parasitics $parasitics"

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -scene $corner]
  set hold [sta::worst_slack -min -scene $corner]
  puts [format "iny slack %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Signal and clock nets with two or more pins and no routed wire. This flow's route metrics carry no such count.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} continue
  set type [$net getSigType]
  if {$type ne "SIGNAL" && $type ne "CLOCK"} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts "iny unrouted $unrouted"
