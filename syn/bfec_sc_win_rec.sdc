# WINDOW PORT BUDGETS
# Read after bfec.sdc when the records part is built alone. Each port shared inside the window
# gets the time its neighbour leaves it, so the two sides of a crossing add up to the period
# less the setup uncertainty.

# Pass state: the scheduler's registers, which its own constraints hold to 400 ps. Its last
# layout delivered them 308 to 371 ps after the edge at WC, and the rest is the wire through
# the window top.
set_input_delay -max 400 -clock core_clk [get_ports {i_busy i_tau* i_q_last*}]

# Slot table: the window's slot table register, wired straight in
set_input_delay -max 100 -clock core_clk [get_ports {i_slot_tab*}]

# Stripe events: straight into registers, from the scheduler by 1,200 ps
# (bfec_sc_win_sched.sdc)
set_input_delay -max 1200 -clock core_clk [get_ports {i_stripe*}]

# The component decoders are laid out alone with the budget between units, so their results
# keep the input delay of bfec.sdc, as does the syndrome beside them from the window top's
# delay register.

# Commit bits: they leave the commit stages 300 ps before the edge (bfec_sc_win_commit.sdc).
set_input_delay -max 1783 -clock core_clk [get_ports {i_commit*}]

# The reliability planes keep the input delay of bfec.sdc, 833 ps, and the block memory's own
# constraints deliver them by then.

# Feed and data-plane access: out by 833 ps, where the commit stages (input delay of bfec.sdc)
# and the block memory take them
set_output_delay -max 1200 -clock core_clk [get_ports {o_feed* o_rmw_*}]

# Reliability access: out by 733 ps, because the window top picks the slots of each lane on
# the way to the block memory
set_output_delay -max 1300 -clock core_clk [get_ports {o_rel_*}]

# HOLD AT THE INPUTS
# Every input is launched by a register or a block memory macro on the window's clock tree,
# and the ring takes the decoder results straight into registers. The minimum delay is this
# part's earliest insertion in its own layout (165 ps at BC) less 20 ps for skew, the rule of
# the tracker. The queues' 126 ps, used before, put about 230 ps of hold buffers on i_tau.
set_input_delay -min 145 -clock core_clk [all_inputs -no_clocks]
