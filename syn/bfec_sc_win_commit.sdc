# WINDOW PORT BUDGETS
# Read after bfec.sdc when the commit stages are built alone. These ports meet a register or
# a short path of the neighbouring part inside the window, not another unit.

# Slot table: the window's own slot table register, wired straight in
set_input_delay -max 100 -clock core_clk [get_ports {i_slot_tab*}]

# Queue counts of the next cycle: a register of the delta queues, taken here into a register.
# Their layout delivered the decoded count at 405 ps at WC, and 45 ps are added for the wire
# between the parts. The look-ahead leaves a register directly, without the decode that the
# 405 ps include.
set_input_delay -max 450 -clock core_clk [get_ports {i_dq_count_next*}]

# Stale bits: this part's query registers, then the tracker's select of one bit in 2,048, then
# one OR into the stale registers here. The capture needs little, so the bits may arrive late.
set_input_delay -max 1733 -clock core_clk [get_ports {i_query_bit*}]

# Commit bits into the records' ring registers, returns into the scheduler's replay registers.
# The queries are query register outputs with no logic and share the loose budget. The
# tracker's constraints take their launch and the stale bits' capture from this part's layout.
set_output_delay -max 300 -clock core_clk [get_ports {o_commit* o_ret_stale* o_ret_code* o_query_*}]

# Pushes: into the delta queues' input stage and their count look-ahead, which takes them at
# 1,285 ps (syn/bfec_sc_win_dq.sdc). Out by 1,240 ps, which leaves 45 ps for the wire.
set_output_delay -max 793 -clock core_clk [get_ports {o_push*}]

# Marks: out by 1,200 ps. The tracker takes them at 730 ps (bfec_sc_win_track.sdc), so this
# pair is closed by the routed figures of both parts, not by the budgets.
set_output_delay -max 833 -clock core_clk [get_ports {o_mark*}]

# The event counts leave the window for the register file with the budget of bfec.sdc.

# HOLD AT THE INPUTS
# Every input is launched by a register on the window's clock tree: the feed by the records'
# ring, the rest as above. The first stage takes the feed straight into registers, so an
# input delay from an ideal clock makes hold repair buffer thousands of direct paths, as it
# did on the drain. The minimum delay is the drain's, whose tree is smaller than this part's
# (9,336 against 14,776 flops).
set_input_delay -min 120 -clock core_clk [all_inputs -no_clocks]
