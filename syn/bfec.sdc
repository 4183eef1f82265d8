set clock_period 2083 ;# ps, the time unit of the ASAP7 libraries
create_clock -name core_clk -period $clock_period [get_ports i_clk]
# Jitter and margin count against setup only. Hold keeps 10 ps for skew that the
# extraction misses, because launch and capture share one edge.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]

# PORT BUDGETS
# Neighbouring blocks launch and capture on the same clock, and each side keeps 40% of the
# period. The minimum delay is a small hold margin against a neighbour's clock-to-output.
# The paths take registered copies of the synchronous reset, and only the register file and
# a few port gates see i_rst_n itself, so it is budgeted like data.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max [expr {0.4 * $clock_period}] -clock core_clk $data_inputs
set_input_delay -min 20 -clock core_clk $data_inputs
set_output_delay -max [expr {0.4 * $clock_period}] -clock core_clk $data_outputs
set_output_delay -min 20 -clock core_clk $data_outputs
