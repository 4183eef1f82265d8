source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

set summary [open $::env(REPORTS_DIR)/corners.txt w]

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [worst_slack -$delay -corner $corner]
    set total [total_negative_slack -$delay -corner $corner]
    puts $summary [format "%s %s worst_slack_ps %.1f tns_ps %.1f" $corner $check $worst $total]
  }
}

# ROUTING
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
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
puts $summary "signal_nets $signal_nets unrouted $unrouted"

set core [$block getCoreArea]
set die [$block getDieArea]
puts $summary [format "die_um %.2f x %.2f" \
  [expr {[$die dx] / double([$block getDbUnitsPerMicron])}] \
  [expr {[$die dy] / double([$block getDbUnitsPerMicron])}]]
puts $summary [format "instances %d" [llength [$block getInsts]]]
close $summary

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 \
    > $::env(REPORTS_DIR)/corner_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -group_path_count 3 \
    > $::env(REPORTS_DIR)/corner_${corner}_hold.rpt
}

# CLOCK INSERTION
# A part's minimum input delay is set from its own insertion delay (see the part's constraints).
foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner > $::env(REPORTS_DIR)/corner_${corner}_latency.rpt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $::env(REPORTS_DIR)/corner_drv.rpt
