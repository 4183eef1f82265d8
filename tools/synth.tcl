proc expand_filelist {list_file} {
  set files {}
  set channel [open $list_file r]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $channel] ""]
  close $channel
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend files {*}[expand_filelist [lindex $words $index]]
    } else {
      lappend files $word
    }
    incr index
  }
  return $files
}

# The make include passes the design, constraints, libraries and result folder in SYN_*.
set top $env(SYN_TOP)
set out $env(SYN_OUT)

# LIBRARIES
# Cells come first and the macros last, because the first library sets the time unit.
foreach lib $env(SYN_LIBS) {
  read_liberty $lib
}
set_dont_use -quiet $env(SYN_DONT_USE)
set_thread_count $env(SYN_THREADS)

# SOURCES
set sources {}
foreach list_file $env(SYN_FILELISTS) {
  lappend sources {*}[expand_filelist $list_file]
}
set options {}
foreach setting $env(SYN_PARAMS) {
  lappend options -parameter $setting
}
foreach module $env(SYN_BLACKBOXES) {
  lappend options -blackbox $module
}
read_rtl -top $top -ignore_assertions {*}$options {*}$sources

# Registers keep the polarity of the RTL, which eqcheck relies on to match them.
set_design_rules -same_polarity
set_reset_inputs i_rst_n

# A sub-module may add its own port budgets after the common constraints.
foreach sdc $env(SYN_SDC) {
  read_sdc $sdc
}

# SYNTHESIS
synthesize -stages $out/stages

# REPORTS
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_estimate -path_count 40 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_check_types > $out/check_types.txt
report_self_check > $out/self_check.txt

write_netlist $out/$top.v
