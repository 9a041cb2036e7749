source $::env(SCRIPTS_DIR)/load.tcl

set report [open $::env(PNR_REPORT) a]
file delete $::env(PNR_REPORT).paths

proc verdict {ok} {
  return [expr {$ok ? "PASS" : "FAIL"}]
}

# The router writes one "violation type" entry for each violation it leaves. Its report is read
# even when the flow stopped later, so that the count is kept.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file]
  set violations [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
  puts $report [format "%-14s %s %s" "router DRC" $violations [verdict [expr {$violations == 0}]]]
} else {
  puts $report "router DRC     not run FAIL"
}

set checks {"routed nets"}
foreach corner $::env(CORNERS) {
  lappend checks "setup $corner" "hold $corner"
}
if {![file exists $::env(RESULTS_DIR)/6_final.odb] || ![file exists $::env(RESULTS_DIR)/6_final.spef]} {
  puts $report [format "%-14s %s" "design" "not run"]
  foreach check $checks {
    puts $report [format "%-14s %s" $check "not run FAIL"]
  }
  close $report
  exit
}

load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# DESIGN
# Fill and tap cells are left out of the count and the area.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
}
puts $report [format "%-14s %d cells %.1f um2" "design" $cells $area]

# ROUTING
# Every signal net with two or more pins must carry a wire.
set needed 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr needed
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $report [format "%-14s %s of %s %s" "routed nets" $routed $needed \
  [verdict [expr {$needed > 0 && $routed == $needed}]]]

# TIMING
# Worst path of each check, with its start and end, for the reader of the report.
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set slack [sta::worst_slack -$side -corner $corner]
    set path [lindex [find_timing_paths -path_delay $side -corner $corner -group_path_count 1] 0]
    set start [get_full_name [[$path startpoint] pin]]
    set end [get_full_name [[$path endpoint] pin]]
    puts $report [format "%-14s %.1f ps %s -> %s %s" "$check $corner" $slack $start $end \
      [verdict [expr {$slack >= 0}]]]
    report_checks -path_delay $side -corner $corner -format full_clock_expanded \
      -fields {slew cap fanout} >> $::env(PNR_REPORT).paths
  }
}

close $report
