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

# Source files of a list, following nested -f lists
proc list_sources {file_list} {
  set sources {}
  set handle [open $file_list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend sources {*}[list_sources [string trim [string range $line 3 end]]]
    } else {
      lappend sources $line
    }
  }
  close $handle
  return $sources
}

read_rtl -top $top {*}[list_sources $file_list]
synthesize -period $period
report_results > $build/$top.rpt
write_netlist -flat -paths $build/$top.v
