# Synthesis of one top at one corner, with a timing and area summary

proc setting {name {default ""}} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return $default
}

proc fail {message} {
  puts "synth: FAILED: $message"
  error $message
}

# Expand a file list into source files
proc list_sources {list_file} {
  set sources {}
  set handle [open $list_file]
  set lines [split [read $handle] "\n"]
  close $handle
  set pending_list 0
  foreach line $lines {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    foreach word $line {
      if {$pending_list} {
        set pending_list 0
        lappend sources {*}[list_sources $word]
      } elseif {$word eq "-f" || $word eq "-F"} {
        set pending_list 1
      } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
        fail "unsupported option $word in $list_file"
      } else {
        lappend sources $word
      }
    }
  }
  return $sources
}

proc read_lines {path} {
  if {![file exists $path]} {
    fail "report $path was not written"
  }
  set handle [open $path]
  set text [read $handle]
  close $handle
  set lines {}
  foreach line [split [string trimright $text "\n"] "\n"] {
    if {![string match "# generated-by:*" $line]} {
      lappend lines $line
    }
  }
  return $lines
}

# Settings from the environment, as tools/synth.mk sets them
set top [setting SYN_TOP]
set out [setting SYN_OUT]
set sdc [setting SYN_SDC]
set file_list [setting SYN_FILELIST]
foreach required {SYN_TOP SYN_OUT SYN_SDC SYN_FILELIST SYN_LIBS} {
  if {[setting $required] eq ""} {
    fail "$required is not set"
  }
}
file mkdir $out

# Libraries
puts "synth: reading libraries"
foreach lib [setting SYN_LIBS] {
  read_liberty $lib
}
foreach lef [setting SYN_LEFS] {
  read_lef $lef
}
set dont_use [setting SYN_DONT_USE]
if {$dont_use ne ""} {
  set_dont_use $dont_use
}
set_thread_count [setting SYN_THREADS 2]

# Registers store the value of the source, never its complement, so that the
# equivalence check can pair them
set_design_rules -same_polarity

# Arrays over 4,096 bits must have gone to macros by now
set_memory_limit 4096

# Sources
puts "synth: reading $file_list for $top"
foreach define [setting SYN_DEFINES] {
  read_rtl -define $define
}
foreach parameter [setting SYN_PARAMS] {
  read_rtl -parameter $parameter
}
read_rtl -top $top {*}[list_sources $file_list]
link_design $top

# Time data pins only before placement (see the constraints)
set pl_before_placement 1
read_sdc $sdc

# Inner stages guide the equivalence check and leave the netlist as it is
puts "synth: building $top"
set stages [setting SYN_STAGES]
if {$stages ne ""} {
  file delete -force $stages
  synthesize -effort medium -stages $stages
} else {
  synthesize -effort medium
}
write_netlist $out/$top.v

# Reports
report_results > $out/results.rpt
report_estimate -path_count 1 > $out/estimate.rpt
report_checks -path_count 1 > $out/timing.rpt
report_checks -path_count 20 -format end > $out/endpoints.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt

# Totals from report_results
set totals {}
foreach line [read_lines $out/results.rpt] {
  if {[regexp {^(cells|registers) (\d+)$} $line -> key value]} {
    dict set totals $key $value
  } elseif {[regexp {^area ([0-9.]+)$} $line -> value]} {
    dict set totals area $value
  } elseif {[regexp {^worst slack (-?[0-9.]+)$} $line -> value]} {
    dict set totals unbuffered_slack $value
  } elseif {[regexp {^worst slack none$} $line]} {
    fail "no timed path in $top"
  } elseif {[regexp {^(total negative slack|cpu|peak memory) } $line]} {
    continue
  } elseif {[regexp {^slacks are by ideal clocks} $line]} {
    continue
  } else {
    fail "unparsed line in results.rpt: $line"
  }
}
foreach key {cells registers area unbuffered_slack} {
  if {![dict exists $totals $key]} {
    fail "results.rpt has no $key"
  }
}

# Worst path of the layout estimate, over the four kinds of path
set worst {}
set current {}
set depth 0
proc close_path {} {
  global current depth worst
  if {$current eq ""} {
    return
  }
  dict set current depth $depth
  if {$worst eq "" || [dict get $current slack] < [dict get $worst slack]} {
    set worst $current
  }
  set current {}
}
foreach line [read_lines $out/estimate.rpt] {
  if {[regexp {^Path from (\S+) to (\S+): starts at [-0-9.]+, arrives at [-0-9.]+, is needed at [-0-9.]+, slack (-?[0-9.]+)$} \
        $line -> start end slack]} {
    close_path
    set current [dict create start $start end $end slack $slack]
    set depth -1
  } elseif {[regexp {^\s+arrival\s+load\s+slew\s+pins\s+cell$} $line]} {
    continue
  } elseif {[regexp {^\s+-?[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+\d+\s+\S+ \(.*\)$} $line]} {
    incr depth
  } elseif {[regexp {^(Module |Figures |Times count |Operators that were built whole|Ends without|Cells have no names here)} $line]} {
    close_path
  } elseif {[regexp {^\s*$} $line]} {
    close_path
  } elseif {[regexp {^\s+[0-9.]+\s+[-0-9.]+\s+[-0-9.]+\s+\d+ bits, .+$} $line] && $current eq ""} {
    continue
  } else {
    fail "unparsed line in estimate.rpt: $line"
  }
}
close_path
if {$worst eq ""} {
  fail "estimate.rpt holds no path"
}

# Summary
set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "period_ps [get_property [get_clocks clk] period]"
puts $summary "slack_estimate_ps [format %.1f [dict get $worst slack]]"
puts $summary "slack_unbuffered_ps [format %.1f [dict get $totals unbuffered_slack]]"
puts $summary "path_start [dict get $worst start]"
puts $summary "path_end [dict get $worst end]"
puts $summary "path_depth [dict get $worst depth]"
puts $summary "cells [dict get $totals cells]"
puts $summary "registers [dict get $totals registers]"
puts $summary "area_um2 [dict get $totals area]"
close $summary

foreach line [read_lines $out/summary.txt] {
  puts "synth: $line"
}
