source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(PNR_REPORT) w]
file delete $::env(PNR_REPORT).paths

proc verdict {ok} {
  return [expr {$ok ? "PASS" : "FAIL"}]
}

# ROUTING
# Every signal net with two or more pins must carry a wire.
set needed 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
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

# The router writes one "violation type" entry for each violation it leaves.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file]
  set violations [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
  puts $report [format "%-14s %s %s" "router DRC" $violations [verdict [expr {$violations == 0}]]]
} else {
  puts $report "router DRC     no report FAIL"
}

# TIMING
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set slack [sta::worst_slack -$side -corner $corner]
    puts $report [format "%-14s %.1f ps %s" "$check $corner" $slack [verdict [expr {$slack >= 0}]]]
    report_checks -path_delay $side -corner $corner -format full_clock_expanded \
      -fields {slew cap fanout} >> $::env(PNR_REPORT).paths
  }
}

close $report
