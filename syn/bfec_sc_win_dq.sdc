# WINDOW PORT BUDGETS
# Read after bfec.sdc when the delta queues are built alone. The query ports sit between the
# issue register of the commit stages and the tracker.
set_input_delay -max 300 -clock core_clk [get_ports {i_query_*}]
set_output_delay -max 300 -clock core_clk [get_ports {o_query_hit*}]
