# Unit summary after the final report: cells, area, slack per corner and routed nets

set summary $::env(REPORTS_DIR)/6_unit_summary.rpt
set handle [open $summary w]
puts $handle "design $::env(DESIGN_NAME)"

# Logic cells, without taps, fillers and end caps
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE" && [$master getType] ne "BLOCK"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $handle "cells $cells"
puts $handle [format "area %.3f" $area]

# Signal nets with two or more pins, and those of them that carry a routed wire
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $handle "nets $nets"
puts $handle "routed_nets $routed"
close $handle

# Worst setup and hold slack at each corner, with the worst paths behind them
foreach corner $::env(CORNERS) {
  set handle [open $summary a]
  puts $handle [format "setup_%s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $handle [format "tns_%s %.2f" $corner [total_negative_slack -max -corner $corner]]
  puts $handle [format "hold_%s %.2f" $corner [worst_slack -min -corner $corner]]
  close $handle
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_unit_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_unit_hold_$corner.rpt
}
set handle [open $summary a]
puts $handle "end"
close $handle
