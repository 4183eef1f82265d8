`verilator_config
// Every waiver names its reason.

// The transmit path and register file are not built: their input ports are read by nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bfec_top.sv" -match "*i_tx_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bfec_top.sv" -match "*i_line_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bfec_top.sv" -match "*i_p*"

// Package constants serve every unit and the testbench; a build of one unit uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/bfec_*pkg.sv"
