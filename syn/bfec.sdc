# Timing constraints of bfec_top, in picoseconds (the unit of the ASAP7 cell libraries).

set clock_period 2083
create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# PORT BUDGETS
# Neighbouring blocks launch and capture on the same clock; each side keeps 40% of the
# period and a small hold margin.
set data_inputs [get_ports {i_llr_valid i_llr* i_rx_tready i_tx_* i_line_ready i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
set data_outputs [all_outputs]

set_input_delay -max [expr 0.4 * $clock_period] -clock core_clk $data_inputs
set_input_delay -min 20 -clock core_clk $data_inputs
set_output_delay -max [expr 0.4 * $clock_period] -clock core_clk $data_outputs
set_output_delay -min 20 -clock core_clk $data_outputs

# The synchronous reset is registered at the top before it fans out, so it is timed
# like a data input.
set_input_delay -max [expr 0.4 * $clock_period] -clock core_clk [get_ports i_rst_n]
set_input_delay -min 20 -clock core_clk [get_ports i_rst_n]
