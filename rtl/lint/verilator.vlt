`verilator_config
// Every waiver names its reason.

// The transmit path is not built: its input ports and the transmit settings are read by nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bfec_top.sv" -match "*i_tx_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bfec_top.sv" -match "*i_line_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bfec_top.sv" -match "*tx_en*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bfec_top.sv" -match "*tx_status*"

// Package constants serve every unit and the testbench; a build of one unit uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/bfec_*pkg.sv"
