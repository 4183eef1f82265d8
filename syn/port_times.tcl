# LAYOUT
foreach lef $::env(PORT_TIMES_LEFS) {
  read_lef $lef
}
foreach lib $::env(PORT_TIMES_LIBS) {
  read_liberty $lib
}
set results $::env(PORT_TIMES_RESULTS)
read_def $results/6_final.def
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# PORT TIMES
# Only the slow corner is loaded, so every figure is a setup figure at WC. An input gets the
# latest arrival that still meets its worst endpoint, its input delay plus that path's slack.
# An output gets the arrival of its latest path. Both are relative to the ideal clock edge.
proc port_vertex {port} {
  foreach vertex [[sta::get_port_pin $port] vertices] {
    if {$vertex ne "NULL"} {
      return $vertex
    }
  }
  return NULL
}

# An input that drives nothing still reports a slack, the negative of its input delay, so
# it is taken out here.
proc port_loads {port} {
  set bterm [[ord::get_db_block] findBTerm [get_full_name $port]]
  if {$bterm eq "NULL" || [$bterm getNet] eq "NULL"} {
    return 0
  }
  return [llength [[$bterm getNet] getITerms]]
}

proc port_time {port direction} {
  set vertex [port_vertex $port]
  if {$vertex eq "NULL" || ($direction eq "input" && [port_loads $port] == 0)} {
    return ""
  }

  # A port with no constrained path reports an infinite slack.
  set path [sta::vertex_worst_slack_path $vertex max]
  if {$path eq "NULL" || [$path slack] > 1e-6} {
    return ""
  }
  if {$direction eq "input"} {
    return [expr {[$path arrival] + [$path slack]}]
  }
  return [[sta::vertex_worst_arrival_path $vertex max] arrival]
}

sta::find_requireds
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set ports [dict create]
foreach port [get_ports *] {
  dict set ports [get_full_name $port] $port
}

set lines {}
set untimed 0
array set bus_worst {}
foreach name [lsort -dictionary [dict keys $ports]] {
  set port [dict get $ports $name]
  set direction [get_property $port direction]
  if {$direction ni {input output} || $name in $clock_ports} {
    continue
  }
  set seconds [port_time $port $direction]
  if {$seconds eq ""} {
    incr untimed
    lappend lines [format "%-40s %-6s %s" $name $direction none]
    continue
  }
  set ps [expr {$seconds * 1e12}]
  lappend lines [format "%-40s %-6s %.1f" $name $direction $ps]

  # Worst bit of a bus: the earliest latest arrival of an input, the latest arrival of an output
  set bus [regsub {\[[0-9]+\]$} $name ""]
  set key "$bus $direction"
  if {![info exists bus_worst($key)]} {
    set bus_worst($key) [list $ps 1]
  } else {
    lassign $bus_worst($key) worst bits
    if {($direction eq "input" && $ps < $worst) || ($direction eq "output" && $ps > $worst)} {
      set worst $ps
    }
    set bus_worst($key) [list $worst [incr bits]]
  }
}

# REPORT
puts "PORT TIMES AT WC (ps from the ideal edge)"
puts [format "%-40s %-6s %s" port dir latest_ps]
puts [join $lines "\n"]
puts ""
puts "BUSES, WORST BIT"
puts [format "%-40s %-6s %-6s %s" bus dir bits latest_ps]
foreach key [lsort -dictionary [array names bus_worst]] {
  lassign $key bus direction
  lassign $bus_worst($key) worst bits
  puts [format "%-40s %-6s %-6d %.1f" $bus $direction $bits $worst]
}
puts ""
puts "ports_timed [expr {[llength $lines] - $untimed}] ports_without_path $untimed"
