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
exit
