# WINDOW PORT BUDGETS
# Read after bfec.sdc when the syndrome store is built alone. A neighbour's register output
# is taken at 300 ps, its clock insertion and clock-to-output at WC, as in the other parts.

# Decoder reads: the scheduler's issue register, and for the slot the window's slot table
# selected by the issue offset
set_input_delay -max 300 -clock core_clk [get_ports {i_rd_valid* i_rd_slot* i_rd_code*}]

# Drain reads: the drain's output stage registers, wired out, by 350 ps (bfec_sc_win_drain.sdc)
set_input_delay -max 350 -clock core_clk [get_ports {i_dr_valid* i_dr_slot* i_dr_pair*}]

# Delta writes: the delta queues' heads, by 500 ps (bfec_sc_win_dq.sdc)
set_input_delay -max 500 -clock core_clk [get_ports {i_dq_wr*}]

# Row slot: the window's fill slot register
set_input_delay -max 300 -clock core_clk [get_ports {i_rsyn_slot*}]

# Column slot: the handoff's done strobe, which reaches the window port at 833 ps (733 ps out
# of the handoff and 100 ps of wire), then one select of the window top. The row and column
# syndromes themselves come from the window port with the input delay of bfec.sdc.
set_input_delay -max 900 -clock core_clk [get_ports {i_csyn_slot*}]

# Decoder inputs: the component decoders are laid out alone with the budget between units,
# so the store delivers by 733 ps, as bfec.sdc sets.

# Row hold flag: read only by a check in the window top, out by 1,200 ps
set_output_delay -max 833 -clock core_clk [get_ports {o_row_held}]

# Drain syndromes: straight into the drain's output registers. The path from the reads to
# these outputs runs through the entry and slot selects, so it gets the rest of the cycle.
set_output_delay -max 100 -clock core_clk [get_ports {o_dr_syn*}]

# HOLD AT THE INPUTS
# The reads, delta writes, drain reads and row slot are launched by registers on the window's
# clock tree. The minimum delay is the delta queues' earliest insertion (126 ps at BC) less
# 20 ps for skew. The store has more flops, so its own tree is no faster. The syndromes and
# the column slot come from the handoff and keep the unit minimum.
set_input_delay -min 100 -clock core_clk [get_ports {i_rd_* i_dq_wr* i_dr_* i_rsyn_slot*}]
