# Slacks at each corner and unrouted nets of the finished layout

set path $::env(REPORTS_DIR)/6_signoff.rpt
file delete -force $path

proc signoff_section {path name} {
  set handle [open $path a]
  puts $handle "section $name"
  close $handle
}

# Worst setup and hold path at each corner
foreach corner $::env(CORNERS) {
  signoff_section $path "$corner setup"
  report_checks -path_delay max -corner $corner -group_path_count 1 -format slack_only \
    -digits 3 >> $path
  signoff_section $path "$corner hold"
  report_checks -path_delay min -corner $corner -group_path_count 1 -format slack_only \
    -digits 3 >> $path
}

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_section $path "routing"
set handle [open $path a]
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted"
close $handle
