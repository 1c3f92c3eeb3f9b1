# Worst setup and hold slack per corner of a routed unit, with the flow's parasitics.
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
