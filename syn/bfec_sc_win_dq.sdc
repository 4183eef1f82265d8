# WINDOW PORT BUDGETS
# Read after bfec.sdc when the delta queues are built alone.

# Queries: the scheduler's issue register, and for the slot the window's slot table selected
# by the issue offset
set_input_delay -max 300 -clock core_clk [get_ports {i_query_*}]

# Pushes: the commit stages deliver them by 1,240 ps (their output budget of 793 ps), and 45 ps
# are added for the wire. Besides the input stage they feed the count look-ahead.
set_input_delay -max 1285 -clock core_clk [get_ports {i_push*}]

# Query hits: the tracker's budget takes them at 1,300 ps (bfec_sc_win_track.sdc), and its
# layout accepts them until 1,329 ps. The compare of the issue against every queued entry
# reached 1,313 ps on this part's layout, so the hits leave by 1,320 ps and this pair is
# closed by the routed figures of both parts.
set_output_delay -max 713 -clock core_clk [get_ports {o_query_hit*}]

# Head entries: from the queue registers through the head select, taken by the store at
# 500 ps. The part's clock reaches the queue registers about 255 ps after the edge at WC, and
# its layout delivered the heads at 456 ps.
set_output_delay -max 1533 -clock core_clk [get_ports {o_wr*}]

# Count of this cycle: read only by a check in the window top, out by 1,200 ps. The pattern
# also takes the count of the next cycle, which the line below sets again.
set_output_delay -max 833 -clock core_clk [get_ports {o_count*}]

# Count of the next cycle: straight from the look-ahead register, taken by the commit stages at
# 450 ps (bfec_sc_win_commit.sdc)
set_output_delay -max 1583 -clock core_clk [get_ports {o_count_next*}]

# HOLD AT THE INPUTS
# Every input is launched by a register on the window's clock tree: the pushes by the commit
# stages' update registers, the queries as above. The queues' input stage takes the pushes
# straight into registers, so an input delay from an ideal clock makes hold repair buffer
# thousands of direct paths, as it did on the drain. The minimum delay is this part's own
# smallest insertion delay, 126 ps at BC on its layout, less 20 ps for skew between branches.
set_input_delay -min 100 -clock core_clk [all_inputs -no_clocks]
