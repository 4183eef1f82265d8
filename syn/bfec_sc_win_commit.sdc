# WINDOW PORT BUDGETS
# Read after bfec.sdc when the commit stages are built alone. These ports meet a register or
# a short path of the neighbouring part inside the window, not another unit.
set_input_delay -max 100 -clock core_clk [get_ports {i_slot_tab*}]
set_input_delay -max 300 -clock core_clk [get_ports {i_dq_count* i_query_bit*}]
set_output_delay -max 300 -clock core_clk [get_ports {o_commit* o_ret_stale* o_ret_code* o_query_*}]
set_output_delay -max 100 -clock core_clk [get_ports {o_push*}]
