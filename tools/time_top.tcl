# The make include passes the top, its netlists, constraints, libraries and report folder in SYN_*.
set top $env(SYN_TOP)
set out $env(SYN_OUT)

# LIBRARIES
foreach lib $env(SYN_LIBS) {
  read_liberty $lib
}
set_thread_count $env(SYN_THREADS)

# LINK
# Each unit netlist is a module of library cells. The top is linked over them as written, so
# nothing is synthesized again, and instance names keep the unit path (u_ldpc_dec/...).
set_flatten_separator /
read_verilog {*}$env(SYN_NETLISTS)
link_design -as_written $top
read_sdc $env(SYN_SDC)

# REPORTS
# Hold is left to layout, which times it at the fast corner after the clock tree is built.
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_checks -path_count 40 > $out/paths.txt
report_checks -path_count 1000 -format end > $out/endpoints.txt
report_worst_slack -max > $out/slack.txt
report_tns -max >> $out/slack.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/check_types.txt

# PATHS BETWEEN UNITS AND AT THE PORTS
set units {}
foreach instance $env(SYN_INSTANCES) {
  lappend units $instance [get_cells -quiet $instance/*]
}
set crossing $out/crossing.txt
close [open $crossing w]
foreach {from from_cells} $units {
  foreach {to to_cells} $units {
    if {$from ne $to} {
      report_checks -from $from_cells -to $to_cells -path_count 3 -format end >> $crossing
    }
  }
}
report_checks -from [all_inputs] -path_count 10 -format end > $out/ports.txt
report_checks -to [all_outputs] -path_count 10 -format end >> $out/ports.txt
report_checks -from [all_inputs] -path_count 3 > $out/paths_in.txt
report_checks -to [all_outputs] -path_count 3 > $out/paths_out.txt
