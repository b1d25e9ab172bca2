# Routed design at each corner: worst setup and hold slack, unrouted nets and
# DRC

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Signal nets with two or more pins and no wire. A count that fails to run
# is written as unknown, which the report check refuses.
proc count_unrouted { } {
  set unrouted 0
  set signal_nets 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    incr signal_nets
    if { [$net getWire] == "NULL" } {
      incr unrouted
      if { $unrouted <= 20 } {
        puts "corner_report: unrouted net [$net getName]"
      }
    }
  }
  return [list $signal_nets $unrouted]
}
if { [catch { count_unrouted } counts] } {
  puts "corner_report: net count failed: $counts"
  set counts {unknown unknown}
}
puts $report "nets [lindex $counts 0] unrouted [lindex $counts 1]"

# Cells, without fillers, taps and other cells that carry no logic
set physical_only [find_physical_only_masters]
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] getName] ni $physical_only } {
    incr cells
  }
}
puts $report "cells $cells"
close $report

# Worst paths of each corner, for the failing-path list
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/6_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/6_${corner}_hold.rpt
}

drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt
