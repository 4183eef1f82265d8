# The make include passes the top, its netlists, constraints, libraries and report folder in SYN_*.
set top $env(SYN_TOP)
set out $env(SYN_OUT)

# Wall time and memory of each step go to the log, so the peak can be put to a step.
set step_start [clock milliseconds]
proc log_step {name} {
  global step_start
  set channel [open /proc/self/status r]
  set status [read $channel]
  close $channel
  regexp -line {^VmRSS:\s*(\d+)} $status -> resident
  regexp -line {^VmHWM:\s*(\d+)} $status -> peak
  set now [clock milliseconds]
  puts [format "STEP %-12s %8.1f s  resident %6.2f GiB  peak %6.2f GiB" $name \
    [expr {($now - $step_start) / 1000.0}] [expr {$resident / 1048576.0}] [expr {$peak / 1048576.0}]]
  set step_start $now
}

# Unit instance that holds a pin, or top for the ports and bfec_top's own cells
proc unit_of {name} {
  set head [lindex [split $name /] 0]
  if {$head in $::env(SYN_INSTANCES)} {
    return $head
  }
  return top
}

# LIBRARIES
foreach lib $env(SYN_LIBS) {
  read_liberty $lib
}
set_thread_count $env(SYN_THREADS)
log_step libraries

# LINK
# Each unit netlist is a module of library cells. The top is linked over them as written, so
# nothing is synthesized again, and instance names keep the unit path (u_ldpc_dec/...).
set_flatten_separator /
read_verilog {*}$env(SYN_NETLISTS)
link_design -as_written $top
log_step link
foreach sdc $env(SYN_SDC) {
  read_sdc $sdc
}
log_step constraints

# REPORTS
# Hold is left to layout, which times it at the fast corner after the clock tree is built.
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
log_step area
report_worst_slack -max > $out/slack.txt
report_tns -max >> $out/slack.txt
log_step slack
report_checks -path_count 40 > $out/paths.txt
report_checks -path_count 1000 -format end > $out/endpoints.txt
log_step paths
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/check_types.txt
log_step rules

# PATHS BETWEEN UNITS AND AT THE PORTS
# The link flattens the units, so their instances have no pins. A net of bfec_top itself keeps
# a name without a separator, and every path that leaves or enters a unit passes through one.
# Timing through these nets, grouped by the unit that drives them, replaces filters over
# every cell of a unit pair, which held most of the memory of the link.
array set driven_by {}
foreach net [get_nets -regexp {[^/]*}] {
  if {[get_full_name $net] eq "i_clk"} {
    continue
  }
  set driver top
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set driver [unit_of [get_full_name $pin]]
  }
  lappend driven_by($driver) $net
}
set boundary_count 0
foreach driver [lsort [array names driven_by]] {
  incr boundary_count [llength $driven_by($driver)]
}
puts "boundary nets $boundary_count in [array size driven_by] groups"
log_step boundary

set crossing $out/crossing.txt
close [open $crossing w]
foreach driver [lsort [array names driven_by]] {
  report_checks -through $driven_by($driver) -path_count 100 -format end >> $crossing
}
log_step crossing

set all_boundary {}
foreach driver [array names driven_by] {
  lappend all_boundary {*}$driven_by($driver)
}
report_checks -through $all_boundary -slack_max 0 -path_count 1000000 -format end \
  > $out/crossing_negative.txt
log_step negative

# Worst slack of each pair of units, and the negative endpoints whose worst path crosses there
array set worst {}
array set negative {}
foreach file [list $crossing $out/crossing_negative.txt] {
  set channel [open $file r]
  foreach line [split [read $channel] \n] {
    if {![regexp {^Endpoint (\S+), slack ([-0-9.]+), from (\S+)} $line -> end slack start]} {
      continue
    }
    set pair "[unit_of $start] [unit_of $end]"
    if {![info exists worst($pair)] || $slack < $worst($pair)} {
      set worst($pair) $slack
    }
    if {$file ne $crossing} {
      incr negative($pair)
    }
  }
  close $channel
}
set channel [open $out/crossing_pairs.txt w]
puts $channel [format "%-14s %-14s %12s %10s" from to worst_ps negative]
foreach pair [lsort [array names worst]] {
  set count [expr {[info exists negative($pair)] ? $negative($pair) : 0}]
  puts $channel [format "%-14s %-14s %12.1f %10d" {*}$pair $worst($pair) $count]
}
close $channel

report_checks -from [all_inputs] -path_count 10 -format end > $out/ports.txt
report_checks -to [all_outputs] -path_count 10 -format end >> $out/ports.txt
report_checks -from [all_inputs] -path_count 3 > $out/paths_in.txt
report_checks -to [all_outputs] -path_count 3 > $out/paths_out.txt
log_step ports
