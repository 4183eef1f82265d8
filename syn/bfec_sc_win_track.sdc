# WINDOW PORT BUDGETS
# Read after bfec.sdc when the tracker is built alone.

# Queries: the commit stages' query registers, wired out with no logic
set_input_delay -max 200 -clock core_clk [get_ports {i_query_*}]

# Stale bits: one OR into the commit stages' stale registers
set_output_delay -max 300 -clock core_clk [get_ports {o_query_bit*}]

# Slot table, issues and marks: the window's slot table register, the scheduler's issue
# register and the commit stages' mark register, each wired straight in
set_input_delay -max 200 -clock core_clk [get_ports {i_set_slot* i_issue* i_mark*}]

# Queued flags: the delta queues' compare of the issue against every queued entry. Their
# layout puts the flags 940 ps after the queries, which arrive 300 ps after the edge.
set_input_delay -max 1300 -clock core_clk [get_ports {i_queued*}]

# The inputs reach the stale bits only through the decodes of the issue, mark and query, so
# they keep the unit minimum delay.
