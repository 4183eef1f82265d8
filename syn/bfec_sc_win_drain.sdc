# WINDOW PORT BUDGETS
# Read after bfec.sdc when the drain is built alone.

# Syndromes: the store delivers them 100 ps before the edge (bfec_sc_win_syn.sdc), straight
# into the output registers here
set_input_delay -max 1933 -clock core_clk [get_ports {i_syn*}]

# Reads: the store and the block memory take the read addresses at 350 ps, straight from the
# read and output stage registers. The memory read strobe passes an AND of the read stage
# first and has 400 ps.
# The drain's clock reaches these registers about 200 ps after the edge at WC, and with the
# clock-to-output and the port buffer they leave at about 340 ps, not the 300 ps that the
# other parts take for a neighbour's register.
set_output_delay -max 1683 -clock core_clk [get_ports {o_mem_slot* o_mem_row* o_syn_*}]
set_output_delay -max 1633 -clock core_clk [get_ports {o_mem_rd}]

# The drained rows leave the window for the outer decoder and the output stage with the
# budget of bfec.sdc.

# HOLD AT THE INPUTS
# Inside the window every drain input is launched by a block memory macro or a register on
# the same clock tree as the drain's own rows, so it cannot change before that tree's insertion
# delay. The drain laid out alone shows 140 ps at BC and 218 ps at WC to its row registers. The
# minimum input delay is the smaller of the two, less 20 ps for skew between the branches.
set_input_delay -min 120 -clock core_clk [all_inputs -no_clocks]
