# Routed design at each corner: worst setup and hold slack, and DRC

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
close $report

# Worst paths of each corner, for the failing-path list
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/6_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/6_${corner}_hold.rpt
}

drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt
