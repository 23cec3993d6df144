# Layout summary after the final report: cells, area, utilisation, slack per corner, routed nets

set summary $::env(REPORTS_DIR)/6_layout_summary.rpt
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
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $handle "cells $cells"
puts $handle [format "area %.3f" $area]
puts $handle [format "core_area %.3f" $core_area]
puts $handle [format "utilisation %.2f" [expr {100.0 * $area / $core_area}]]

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
  report_checks -path_delay max -corner $corner -group_path_count 20 -endpoint_path_count 1 -sort_by_slack \
    -format full_clock_expanded -fields {input_pin} > $::env(REPORTS_DIR)/6_layout_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -endpoint_path_count 1 -sort_by_slack \
    -format full_clock_expanded -fields {input_pin} > $::env(REPORTS_DIR)/6_layout_hold_$corner.rpt
}
set handle [open $summary a]
puts $handle "end"
close $handle
