# Synthesis of one unit on its own for fault simulation, ASAP7 slow corner, flat netlist
# Words: build folder, top module, file list, clock period in ps, liberty files...
set build [lindex $argv 0]
set top [lindex $argv 1]
set file_list [lindex $argv 2]
set period [lindex $argv 3]
set libraries [lrange $argv 4 end]

foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity

source [file join [file dirname [info script]] file_list.tcl]

read_rtl -top $top {*}[list_sources $file_list]
synthesize -period $period
report_results > $build/$top.rpt
write_netlist -flat -paths $build/$top.v
