# Setup and hold timing of the synthesized netlist at the corner whose libraries are given.
foreach lib $::env(INY_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(INY_NETLIST)
link_design iny_dcoh
read_sdc $::env(INY_SDC)

# REPORTS
set report_dir $::env(INY_REPORT_DIR)
report_worst_slack -max -digits 1 > $report_dir/sta_worst_setup.rpt
report_worst_slack -min -digits 1 > $report_dir/sta_worst_hold.rpt
report_tns -digits 1 > $report_dir/sta_tns.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -digits 1 \
  > $report_dir/sta_setup_paths.rpt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -digits 1 \
  > $report_dir/sta_hold_paths.rpt

# NAMED PATHS
# Structures that the worst paths can hide, each reported alone. A pattern that matches nothing is written as such,
# and report.py fails on it, so a renamed structure is noticed.
set named_paths {
  {reset_release {ports rst_n} {}}
  {snoop_response_pick {cells u_snp.u_rsp_age.*} {}}
  {link_state_to_tag_s3 {cells u_maint.recover_state*} {cells u_tag.g_bank*.u_bank.*}}
  {tag_s2_compare_with_forwarding {} {cells {u_tag.g_bank*.u_bank.s3?* u_tag.g_bank*.u_bank.u_arrays.s3_*}}}
  {tag_s3_decision_to_s2_victim {cells u_tag.g_bank*.u_bank.u_flags.*} {cells {u_tag.g_bank*.u_bank.u_decide.evict_* u_tag.g_bank*.u_bank.u_decide.victim_*}}}
  {tag_write_stage_to_state_macros {cells {u_tag.g_bank*.u_bank.u_arrays.w_* u_tag.g_bank*.u_bank.u_arrays.u_state.wr_*}} {pins u_tag.g_bank*.u_bank.u_arrays.u_state.*u_macro/w*_in*}}
  {axi_read_slot_next {cells u_axi_in_*.u_rd.slot_next*} {}}
  {write_tracker_retire_lanes {} {cells u_wb.u_retire.*}}
  {reorder_slot_to_macro_address {} {pins u_axi_in_*.u_rd.u_rob_data.*u_macro/*addr_in*}}
  {data_write_to_macro_rows {} {pins u_data.g_bank*.u_bank.u_array.*u_macro/wd_in*}}
}
proc named_objects {spec} {
  if {$spec eq {}} {
    return {}
  }
  lassign $spec kind pattern
  if {$kind eq "cells"} {
    return [get_cells -quiet $pattern]
  }
  if {$kind eq "ports"} {
    return [get_ports -quiet $pattern]
  }
  return [get_pins -quiet $pattern]
}
set named_report [open $report_dir/sta_named_paths.rpt w]
close $named_report
foreach entry $named_paths {
  lassign $entry name from_spec to_spec
  set from [named_objects $from_spec]
  set to [named_objects $to_spec]
  set args {}
  if {$from_spec ne {}} {
    if {[llength $from] == 0} {
      set named_report [open $report_dir/sta_named_paths.rpt a]
      puts $named_report "Named: $name no match for [lindex $from_spec 1]"
      close $named_report
      continue
    }
    lappend args -from $from
  }
  if {$to_spec ne {}} {
    if {[llength $to] == 0} {
      set named_report [open $report_dir/sta_named_paths.rpt a]
      puts $named_report "Named: $name no match for [lindex $to_spec 1]"
      close $named_report
      continue
    }
    lappend args -to $to
  }
  set named_report [open $report_dir/sta_named_paths.rpt a]
  puts $named_report "Named: $name"
  close $named_report
  report_checks -path_delay max -group_path_count 1 -digits 1 {*}$args >> $report_dir/sta_named_paths.rpt
}
exit
