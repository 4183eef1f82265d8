source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

# PORT PATHS
# One report per port group and corner, inputs from the port and outputs to it, so the time a
# part spends on a port shared with a neighbour can be read off its own layout.
set groups {}
foreach port [get_ports -quiet *] {
  set name [get_full_name $port]
  if {$name eq "i_clk"} {
    continue
  }
  regsub {\[.*$} $name {} base
  if {[lsearch -exact $groups $base] < 0} {
    lappend groups $base
  }
}

foreach corner $::env(CORNERS) {
  foreach base $groups {
    set ports [get_ports -quiet "${base}*"]
    set file $::env(REPORTS_DIR)/port_${corner}_${base}.rpt
    if {[string match "i_*" $base]} {
      report_checks -from $ports -path_delay max -corner $corner -format full_clock_expanded > $file
    } else {
      report_checks -to $ports -path_delay max -corner $corner -format full_clock_expanded > $file
    }
  }
}
