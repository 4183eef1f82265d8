`verilator_config
// Every waiver names its reason.

// The register file counts received frames only; the transmit frame event has no counter yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bfec_top.sv" -match "*tx_ev_frame*"

// Package constants serve every unit and the testbench; a build of one unit uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/bfec_*pkg.sv"

// Layer stages of the first iteration have no earlier message to register.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldpc/bfec_ldpc_layer.sv" -match "*i_msg*"
