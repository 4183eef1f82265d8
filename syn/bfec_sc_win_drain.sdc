# Read after bfec.sdc for the drain taken alone.
# Inside the window every drain input is launched by a block memory macro or a register on
# the same clock tree as the drain's own rows, so it cannot change before that tree's insertion
# delay. The drain laid out alone shows 140 ps at BC and 218 ps at WC to its row registers. The
# minimum input delay is the smaller of the two, less 20 ps for skew between the branches.
set_input_delay -min 120 -clock core_clk [all_inputs -no_clocks]
