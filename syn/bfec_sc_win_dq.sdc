# WINDOW PORT BUDGETS
# Read after bfec.sdc when the delta queues are built alone.

# Queries: the scheduler's issue register, and for the slot the window's slot table selected
# by the issue offset
set_input_delay -max 300 -clock core_clk [get_ports {i_query_*}]

# Query hits: into the tracker's stale bits, gated by the decoded issue position
set_output_delay -max 300 -clock core_clk [get_ports {o_query_hit*}]

# HOLD AT THE INPUTS
# Every input is launched by a register on the window's clock tree: the pushes by the commit
# stages' update registers, the queries as above. The queues' input stage takes the pushes
# straight into registers, so an input delay from an ideal clock makes hold repair buffer
# thousands of direct paths, as it did on the drain. The minimum delay is the drain's, whose
# tree is smaller than this part's (9,336 against 12,128 flops).
set_input_delay -min 120 -clock core_clk [all_inputs -no_clocks]
