# WINDOW PORT BUDGETS
# Read after bfec.sdc when the tracker is built alone. The query path leaves the commit stages'
# query registers and returns into their stale registers, so both ends come from the commit
# stages' own layout, timed in its clock. The budget leaves this part 772 ps, with the queries
# in at 1,060 ps and the stale bits out by 1,823 ps. The commit stages' current layout sends
# the queries at 1,071 ps and takes the stale bits until 1,791 ps, so the loop is about 23 ps
# short, and a layout held to those 720 ps missed by 31 ps.

# Queries: the commit stages' query registers, wired out with no logic
set_input_delay -max 1060 -clock core_clk [get_ports {i_query_*}]

# Stale bits: one OR into the commit stages' stale registers
set_output_delay -max 210 -clock core_clk [get_ports {o_query_bit*}]

# Slot table and issues: the window's slot table register and the scheduler's issue register,
# wired straight in
set_input_delay -max 300 -clock core_clk [get_ports {i_set_slot* i_issue*}]

# Marks: the commit stages' mark register, which their layout delivers by 728 ps at WC
set_input_delay -max 730 -clock core_clk [get_ports {i_mark*}]

# Queued flags: the delta queues' compare of the issue against every queued entry. Their
# layout puts the flags 940 ps after the queries, which the scheduler's layout delivers within
# 300 ps of the edge.
set_input_delay -max 1300 -clock core_clk [get_ports {i_queued*}]

# HOLD AT THE INPUTS
# Every input is launched by a register on the window's clock tree. With the unit minimum delay
# hold repair buffered the stale bits' inputs by up to 340 ps, which cost the queued flags their
# setup. The minimum delay is this part's earliest insertion (116 ps at BC) less 20 ps for skew.
set_input_delay -min 95 -clock core_clk [all_inputs -no_clocks]
