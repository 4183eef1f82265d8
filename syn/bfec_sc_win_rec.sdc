# WINDOW PORT BUDGETS
# Read after bfec.sdc when the records part is built alone. The pass state comes straight from
# registers of the schedule and the slot table from a register of the window top. The commit
# bits leave the commit stages 300 ps before the edge (bfec_sc_win_commit.sdc).
set_input_delay -max 100 -clock core_clk [get_ports {i_busy i_tau* i_slot_tab*}]
set_input_delay -max 1783 -clock core_clk [get_ports {i_commit*}]

# HOLD AT THE INPUTS
# Every input is launched by a register or a block memory macro on the window's clock tree,
# and the ring takes the decoder results straight into registers. The minimum delay is the
# delta queues' earliest insertion (126 ps at BC), less 20 ps for skew, a part of about the
# same flop count.
set_input_delay -min 100 -clock core_clk [all_inputs -no_clocks]
