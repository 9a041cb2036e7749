array set opt {-dont_use {} -keep {} -params {} -stages 0 -threads 4}
array set opt $argv
set top $opt(-top)
set out $opt(-out)
file mkdir $out

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# SOURCES
# A file list holds paths from the repository root and -y folders, where modules are found by name.
set files {}
set folders {}
set words {}
foreach line [split [read_text $opt(-list)] \n] {
  regsub {(//|#).*} $line {} line
  lappend words {*}$line
}
for {set i 0} {$i < [llength $words]} {incr i} {
  set word [lindex $words $i]
  if {$word eq "-y"} {
    incr i
    lappend folders -library_dir [lindex $words $i]
  } else {
    lappend files $word
  }
}

# LIBRARIES
# The macros come last, because the first library sets the time unit.
foreach lib $opt(-libs) {
  read_liberty $lib
}
if {$opt(-dont_use) ne ""} {
  set_dont_use -quiet $opt(-dont_use)
}
set_thread_count $opt(-threads)

# DESIGN
set parameters {}
foreach parameter $opt(-params) {
  lappend parameters -parameter $parameter
}
read_rtl -top $top {*}$parameters {*}$folders {*}$files
if {$opt(-keep) ne ""} {
  set_keep_hierarchy $opt(-keep)
}
set_design_rules -same_polarity
read_sdc $opt(-sdc)

# Gates are sized for 98.5% of the period, about 47 ps short of the clock at 320 MHz. Sized for
# the whole period, the adder trees of czf_tone were built just to meet it and the block estimate
# moved between +3 and +32 ps from run to run, leaving layout nothing.
set_layout_estimate -figures {aim 0.985}
set instances {}
foreach module $opt(-keep) {
  foreach cell [get_cells -hierarchical -filter "is_hierarchical == true && ref_name == $module"] {
    dict set instances [get_full_name $cell] $module
  }
}

if {$opt(-stages)} {
  synthesize -stages $out/stages
  write_reference $out/reference.v
} else {
  synthesize
}

# REPORTS
report_results > $out/results.rpt
report_checks -path_count 10 > $out/paths.rpt
report_estimate > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
write_netlist $out/$top.v

# SUMMARY
# One line per figure, for the make rules and the reader.
set summary [open $out/summary.txt w]
set results [read_text $out/results.rpt]
foreach key {cells area} {
  if {[regexp -line "^$key (\\S+)" $results -> value]} {
    puts $summary "$key $value"
  }
}

# The estimate of the layout buffers ports and wide nets, and the ideal timing does not. Its paths
# are timed against the aim, so the share of the period that the aim leaves is added back to give
# the slack against the clock.
set estimate [read_text $out/estimate.rpt]
set worst ""
if {![regexp -line {period \S+, of which the aim leaves (\S+) unused} $estimate -> unused]} {
  set estimate ""
}
foreach {-> start end slack} [regexp -all -inline -line \
    {^Path from (\S+) to (\S+): .*, slack (\S+)$} $estimate] {
  set slack [format %.3f [expr {$slack + $unused}]]
  if {$worst eq "" || $slack < $worst_slack} {
    set worst "$start -> $end slack $slack"
    set worst_slack $slack
  }
}
if {$worst ne ""} {
  puts $summary "worst_path_estimate $worst"
}
set paths [read_text $out/paths.rpt]
if {[regexp -line {^Endpoint (\S+), slack (\S+)} $paths -> end slack]
    && [regexp -line {^Startpoint (\S+),} $paths -> start]} {
  puts $summary "worst_path_ideal $start -> $end slack $slack"
}
set usage {}
set block ""
foreach line [split [read_text $out/cells.rpt] \n] {
  if {[regexp {^=== (\S+) ===$} $line -> name]} {
    set block $name
  } elseif {[regexp {^\s+(\d+)\s+(\S+) cells$} $line -> count area]} {
    dict set usage $block "cells $count area $area"
  }
}
dict for {instance module} $instances {
  report_checks -to $instance/* -format end > $out/paths_$instance.rpt
  set line "unit $module $instance"
  if {[dict exists $usage $module]} {
    append line " [dict get $usage $module]"
  }
  if {[regexp -line {^Endpoint (\S+), slack (\S+), from (\S+)$} \
      [read_text $out/paths_$instance.rpt] -> end slack start]} {
    append line " worst_path_ideal $start -> $end slack $slack"
  }
  puts $summary $line
}
close $summary
