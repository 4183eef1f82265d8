`verilator_config
// Every waiver names its reason.

// Package constants serve every unit and the testbench; a build of one unit uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/bfec_*pkg.sv"

// Layer stages of the first iteration have no earlier message to register.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldpc/bfec_ldpc_layer.sv" -match "*i_msg*"
