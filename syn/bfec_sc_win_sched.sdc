# WINDOW PORT BUDGETS
# Read after bfec.sdc when the scheduler is built alone. A neighbour's register output is
# taken at 300 ps, its clock insertion and clock-to-output at WC.

# Launch: the handoff's start strobe, at 833 ps on the window port (733 ps out of the handoff
# and 100 ps of wire), then the gates of the window top's launch. The launch context comes
# from registers of the window top through its own selects, which keep the input delay of
# bfec.sdc.
set_input_delay -max 900 -clock core_clk [get_ports {i_start}]

# Stale returns: the commit stages deliver them 300 ps before the edge
# (bfec_sc_win_commit.sdc), into the stale map registers here.
set_input_delay -max 1733 -clock core_clk [get_ports {i_ret_stale* i_ret_code*}]

# Issues: the store, the delta queues and the tracker take them at 300 ps, and the window top
# selects the read slot from the offset before two of them, so the register leaves 50 ps for
# that select.
set_output_delay -max 1783 -clock core_clk [get_ports {o_issue*}]

# Pass state and last stripe: registers and one add, which the records part takes at 400 ps.
# The busy bit also goes into the window top's launch, which has until the 900 ps above.
set_output_delay -max 1633 -clock core_clk [get_ports {o_busy o_tau* o_q_last*}]

# Stripe events: straight into the records' event registers, which take them at 1,200 ps
set_output_delay -max 833 -clock core_clk [get_ports {o_stripe*}]

# The unreplayed event leaves the window for the register file with the budget of bfec.sdc.
