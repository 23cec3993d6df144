# Synthesis of pdl_frame for ASAP7 at the slow corner, with the frame's constraints
# Words: build folder, file list, constraints, liberty files...
set build [lindex $argv 0]
set file_list [lindex $argv 1]
set constraints [lindex $argv 2]
set libraries [lrange $argv 3 end]

foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
source [file join [file dirname [info script]] file_list.tcl]

set sources [list_sources $file_list]
read_rtl -top pdl_frame {*}$sources
read_sdc $constraints
synthesize
report_results > $build/results.rpt
report_checks -path_delay max -group_count 100 > $build/timing_max.rpt
report_checks -path_delay min -group_count 5 > $build/timing_min.rpt
report_checks -path_delay max -slack_max 0 -format end -group_count 100000 > $build/violators.rpt
report_cell_usage > $build/cells.rpt

# Figures for the timing check of make synth
set summary [open $build/timing_summary.txt w]
puts $summary "setup_worst_slack_ps [worst_slack -max]"
puts $summary "setup_total_negative_slack_ps [total_negative_slack -max]"
close $summary
write_netlist $build/pdl_frame_synth.v
