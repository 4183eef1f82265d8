# WINDOW PORT BUDGETS
# Read after bfec.sdc when the block memory is built alone. A neighbour's register output is
# taken at 300 ps, its clock insertion and clock-to-output at WC.

# Fill slot: the window's fill slot register. The tile writes come from the window port with
# the input delay of bfec.sdc.
set_input_delay -max 300 -clock core_clk [get_ports {i_fill_slot*}]

# Reliability reads and data-plane accesses: the records part delivers them by 833 ps, the
# reads by 733 ps ahead of the window top's slot select
set_input_delay -max 833 -clock core_clk [get_ports {i_rel_rd i_rel_lane* i_rmw_*}]

# Drain reads: the drain's read stage registers, which its layout delivers by 350 ps
# (bfec_sc_win_drain.sdc), and for the strobe the AND behind them
set_input_delay -max 350 -clock core_clk [get_ports {i_dr_slot* i_dr_row*}]
set_input_delay -max 400 -clock core_clk [get_ports {i_dr_rd}]

# Read buses: the records part and the drain take these inputs at 833 ps, the input delay of
# bfec.sdc, so the macro outputs and the slot selects must be through by then.
set_output_delay -max 1200 -clock core_clk [get_ports {o_rel_row* o_rel_col* o_dr_tiles*}]

# HOLD AT THE INPUTS
# Every input but the tile writes is launched by a register on the window's clock tree. The
# minimum delay is the delta queues' earliest insertion (126 ps at BC) less 20 ps for skew.
set_input_delay -min 100 -clock core_clk [get_ports {i_fill_slot* i_rel_* i_rmw_* i_dr_*}]
