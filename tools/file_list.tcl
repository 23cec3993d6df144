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
